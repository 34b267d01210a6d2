# ============================================================================
# constraint.sdc : clock and port timing of the governor
# ============================================================================

set clk_name       clk_i
set clk_period     1876
set input_max      [expr {$clk_period * 0.2}]
set input_min      [expr {$clk_period * 0.05}]
set output_max     [expr {$clk_period * 0.2}]
set output_min     [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# ============================================================================
# Ports
# ============================================================================

set_input_delay  -max $input_max  -clock $clk_name [all_inputs -no_clocks]
set_input_delay  -min $input_min  -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]
