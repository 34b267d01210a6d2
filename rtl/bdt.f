+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_tick.sv
rtl/bdt_activity_monitor.sv
rtl/bdt_preempt.sv
rtl/bdt_prog_seq.sv
rtl/bdt_gate_fsm.sv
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
rtl/bdt_cfg_validate.sv
rtl/bdt_regs_pkg.sv
rtl/bdt_regs_apb.sv
rtl/bdt_regs_settings.sv
rtl/bdt_regs_shadow.sv
rtl/bdt_regs_irq.sv
rtl/bdt_regs.sv
rtl/bdt_telemetry.sv
rtl/bdt_droop.sv
rtl/bdt_top.sv
