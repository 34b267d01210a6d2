-f rtl/bdt.f
syn/bdt_layout_top.sv
-f dv/tb_netlist.f
