+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_adm_prefix.sv
rtl/bdt_adm_csa_tree.sv
rtl/bdt_adm_scan.sv
rtl/bdt_adm_queue.sv
rtl/bdt_adm_window.sv
rtl/bdt_adm_grant.sv
rtl/bdt_adm_aging.sv
rtl/bdt_adm_bypass.sv
rtl/bdt_admission.sv
dv/model/bdt_adm_model_pkg.sv
dv/tb/bdt_adm_source_pkg.sv
dv/tb/bdt_adm_check_pkg.sv
dv/tb/bdt_adm_tb_pkg.sv
dv/tb/bdt_adm_bench_pkg.sv
dv/tb/bdt_adm_test_pkg.sv
dv/tb/bdt_adm_tb.sv
