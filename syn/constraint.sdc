# ============================================================================
# constraint.sdc : clock and port timing of the governor
# ============================================================================

current_design bdt_top

set clk_name       clk_i
set clk_period     1876
set input_max      [expr {$clk_period * 0.2}]
set input_min      0
set output_max     [expr {$clk_period * 0.2}]
set output_min     0

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# ============================================================================
# Ports
# ============================================================================

set_input_delay  -max $input_max  -clock $clk_name [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# The reset is not timed because it has no buffer tree before placement, and
# its fan-out to every register would hide the data paths.
set_false_path -from [get_ports rst_ni]
