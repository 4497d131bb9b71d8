# Hold repair limit of the global-route pass
# The hold margin of this pass buffers every register that drives an output port, and
# units with wide registered outputs (nd_codegen) need more buffers than the default cap
# of a fifth of the instances. Raise the cap for this pass only.
rename repair_timing_helper orfs_repair_timing_helper
proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent $::env(ND_GRT_HOLD_BUFFERS)
}
