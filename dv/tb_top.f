-f rtl/bdt.f
dv/model/bdt_adm_model_pkg.sv
dv/model/bdt_droop_model_pkg.sv
dv/model/bdt_prog_model_pkg.sv
dv/model/bdt_model_pkg.sv
dv/model/bdt_reg_model_pkg.sv
dv/tb/bdt_tb_setup_pkg.sv
dv/tb/bdt_tb_core_pkg.sv
dv/tb/bdt_tb_check_pkg.sv
dv/tb/bdt_tb_current_pkg.sv
+incdir+dv/tb
dv/tb/bdt_tb_top.sv
