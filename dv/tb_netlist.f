dv/tb/bdt_netlist_tb.sv
