+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_gate_fsm.sv
rtl/bdt_prog_seq.sv
rtl/bdt_avail.sv
rtl/bdt_adm_prefix.sv
rtl/bdt_adm_csa_tree.sv
rtl/bdt_adm_scan.sv
rtl/bdt_adm_queue.sv
rtl/bdt_adm_window.sv
rtl/bdt_adm_grant.sv
rtl/bdt_adm_aging.sv
rtl/bdt_adm_bypass.sv
rtl/bdt_admission.sv
dv/formal/bdt_formal_pkg.sv
dv/formal/bdt_formal_dut.sv
dv/formal/bdt_formal_membership.sv
dv/formal/bdt_formal_cfg_check.sv
dv/formal/bdt_formal_shadow.sv
dv/formal/bdt_formal_window.sv
dv/formal/bdt_formal_checker.sv
dv/formal/bdt_formal_queue_check.sv
dv/formal/bdt_formal_scan_check.sv
dv/formal/bdt_formal_engine_check.sv
dv/formal/bdt_formal_protocol_check.sv
dv/formal/bdt_formal_gate_check.sv
dv/formal/bdt_formal_sim.sv
