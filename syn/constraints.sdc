# Clock and port timing of Noddy-RACH
set clk_period 2350
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port
# Cycle jitter and skew estimate for setup. A hold check compares launch and capture on
# the same edge, so jitter does not apply, and after clock tree synthesis the real skew is
# propagated. Hold keeps only a small margin for the estimate of the tree before routing.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Ports take 40 percent of the period outside
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock $inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]

# Every port meets a flop of a neighbouring unit on the same clock tree, whose insertion
# delay is about 100 ps at the fast corner. It delays the earliest input by that much plus
# clock-to-Q, and it delays the capture of an output, hence the negative minimum.
set_input_delay -min [expr {$clk_period * 0.06}] -clock core_clock $inputs
set_output_delay -min [expr {-$clk_period * 0.04}] -clock core_clock [all_outputs]
