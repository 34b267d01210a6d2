+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_telemetry.sv
dv/tb/bdt_telemetry_tb.sv
