+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_droop.sv
dv/model/bdt_droop_model_pkg.sv
dv/tb/bdt_droop_stim_pkg.sv
dv/tb/bdt_droop_tb_pkg.sv
dv/tb/bdt_droop_tests_pkg.sv
dv/tb/bdt_droop_tb.sv
