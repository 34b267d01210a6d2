+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_prog_seq.sv
rtl/bdt_gate_fsm.sv
rtl/bdt_avail.sv
dv/tb/bdt_avail_tb.sv
