+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_cfg_validate.sv
rtl/bdt_regs_pkg.sv
rtl/bdt_regs_apb.sv
rtl/bdt_regs_settings.sv
rtl/bdt_regs_shadow.sv
rtl/bdt_regs_irq.sv
rtl/bdt_regs.sv
dv/tb/bdt_regs_tb.sv
