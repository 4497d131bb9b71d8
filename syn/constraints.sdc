# Clock and port timing of Noddy-RACH
set clk_period 2350
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port
# Cycle jitter and skew estimate for setup. A hold check compares launch and capture on
# the same edge, so jitter does not apply, and after clock tree synthesis the real skew is
# propagated. Hold keeps only a small margin for the estimate of the tree before routing.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Every input comes from a flop of a neighbouring unit on the same clock tree. Refer the input
# delays to the clock pin of one register of this unit, which is as late as that flop at either
# corner. Absolute minimum delays failed hold on every directly registered input of a large
# unit, whose flops take the clock 200 to 350 ps after the edge. OpenSTA keeps one reference pin
# for the minimum and the maximum of a port, so the input maximum is referred as well, which
# makes its setup check stricter by the insertion delay.
set inputs [delete_from_list [all_inputs] $clk_port]
set reference [lindex [all_registers -clock_pins] 0]

# Ports take 40 percent of the period outside
set_input_delay -max [expr {$clk_period * 0.4}] -clock core_clock -reference_pin $reference $inputs
set_output_delay -max [expr {$clk_period * 0.4}] -clock core_clock [all_outputs]

# The input minimum is clock-to-Q of the neighbour's flop, the earlier absolute 141 ps less the
# 100 ps of fast-corner insertion delay that it held. Outputs stay absolute, with the capturing
# flop at 100 ps, because a reference pin would move their maximum as well and relax its setup
# check by the insertion delay.
set_input_delay -min [expr {$clk_period * 0.06 - 100}] -clock core_clock -reference_pin $reference \
    $inputs
set_output_delay -min [expr {-$clk_period * 0.04}] -clock core_clock [all_outputs]

# Reset masks these valid, ready and interrupt outputs in the cycle it is asserted. That path
# needs no timing, because AXI4 and APB let a reset drive them low at any time, and at the
# deassertion each masked flop still holds its reset value, so the port stays low whatever the
# delay of the mask. o_s_axis_tready, o_m_axi_bready and o_ending_ready rise with i_rst_n at the
# deassertion, so their paths from it stay timed.
set reset_masked [get_ports -quiet {o_m_axi_awvalid o_m_axi_wvalid o_apb_pready o_apb_pslverr o_irq}]
if {[llength $reset_masked] > 0} {
  set_false_path -from [get_ports i_rst_n] -to $reset_masked
}
