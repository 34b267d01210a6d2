+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_activity_monitor.sv
dv/tb/bdt_monitor_tb.sv
