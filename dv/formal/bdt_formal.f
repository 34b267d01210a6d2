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
rtl/bdt_regs_pkg.sv
rtl/bdt_cfg_validate.sv
rtl/bdt_regs_apb.sv
rtl/bdt_regs_irq.sv
rtl/bdt_regs_settings.sv
rtl/bdt_regs_shadow.sv
rtl/bdt_regs.sv
bdt_formal_pkg.sv
bdt_formal_dut.sv
bdt_formal_membership.sv
bdt_formal_cfg_check.sv
bdt_formal_shadow.sv
bdt_formal_window.sv
bdt_formal_harness.sv
bdt_formal_b2.sv
bdt_formal_engine.sv
bdt_formal_queue_check.sv
bdt_formal_queue_port.sv
bdt_formal_gates.sv
bdt_formal_scan_check.sv
bdt_formal_queue.sv
bdt_formal_avail.sv
bdt_formal_regs.sv
bdt_formal_latency.sv
bdt_formal_urgent.sv
bdt_formal_b2_engine.sv
