+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_gate_fsm.sv
dv/tb/bdt_gate_tb.sv
