# Clock and port timing of Noddy-RACH
set clk_period 2350
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks core_clock]

# Ports: 40 percent of the period outside, 30 ps hold margin
set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock $inputs
set_input_delay -min 30 -clock core_clock $inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]
set_output_delay -min 30 -clock core_clock [all_outputs]
