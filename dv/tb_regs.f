+incdir+rtl
rtl/bdt_pkg.sv
rtl/bdt_cfg_validate.sv
rtl/bdt_regs.sv
dv/tb/bdt_regs_tb.sv
