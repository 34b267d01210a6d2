+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_preempt.sv
dv/tb/bdt_preempt_tb.sv
