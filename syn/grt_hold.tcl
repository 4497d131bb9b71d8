# Hold repair limit of the clock-tree and global-route passes
# Hold repair buffers every register that drives an output port, and units with wide
# registered outputs (nd_codegen, nd_report_dma) need more buffers than the default cap
# of a fifth of the instances. Raise the cap for these two passes only.
rename repair_timing_helper orfs_repair_timing_helper
proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent $::env(ND_GRT_HOLD_BUFFERS)
}
