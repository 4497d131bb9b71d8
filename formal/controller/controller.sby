# Multi-dwell controller proofs
#
# Ownership and displacement, 4 contexts and 4 tombstones: k-induction at depth 8 and a bounded
# check at depth 20.
# Live weight, the whole controller at 4 contexts and 4 tombstones with the limit scaled to the
# contexts (64 x 4 / 64 = 4), one configuration for the even carriers and one for the odd:
# k-induction at depth 8 and a bounded check at depth 20.
# Bound, the timeout unit at 4 contexts with bounds of 20 to 68 cycles: k-induction at depth 12
# and a bounded check at depth 40.
[tasks]
own_bmc own
own_prove own
weight_bmc weight
weight_prove weight
bound_bmc bound
bound_prove bound

[options]
own_bmc: mode bmc
own_bmc: depth 20
own_prove: mode prove
own_prove: depth 8
weight_bmc: mode bmc
weight_bmc: depth 20
weight_prove: mode prove
weight_prove: depth 8
bound_bmc: mode bmc
bound_bmc: depth 40
bound_prove: mode prove
bound_prove: depth 12

[engines]
own_bmc: smtbmc bitwuzla
own_prove: smtbmc bitwuzla
weight_bmc: smtbmc bitwuzla
weight_prove: smtbmc bitwuzla
bound_bmc: smtbmc bitwuzla
bound_prove: smtbmc bitwuzla

[script]
own: read_slang -DFORMAL --single-unit --top fm_controller nd_pkg.sv nd_fifo.sv nd_ram_1r1w.sv fm_defines.svh nd_verify_pkg.sv nd_controller_pkg.sv nd_ctrl_timeout.sv nd_ctrl_tombs.sv nd_ctrl_displace.sv nd_ctrl_alloc.sv nd_ctrl_word.sv nd_ctrl_live.sv nd_ctrl_state.sv nd_controller.sv fm_controller.sv
own: prep -top fm_controller
weight: read_slang -DFORMAL --single-unit --top fm_weight nd_pkg.sv nd_fifo.sv nd_ram_1r1w.sv fm_defines.svh nd_verify_pkg.sv nd_controller_pkg.sv nd_ctrl_timeout.sv nd_ctrl_tombs.sv nd_ctrl_displace.sv nd_ctrl_alloc.sv nd_ctrl_word.sv nd_ctrl_live.sv nd_ctrl_state.sv nd_controller.sv fm_weight.sv
weight: prep -top fm_weight
bound: read_slang -DFORMAL --single-unit --top fm_timeout nd_pkg.sv fm_defines.svh nd_controller_pkg.sv nd_ctrl_timeout.sv fm_timeout.sv
bound: prep -top fm_timeout

[files]
../../rtl/pkg/nd_pkg.sv
../../rtl/common/nd_fifo.sv
../../rtl/common/nd_ram_1r1w.sv
../../rtl/verify/nd_verify_pkg.sv
../../rtl/controller/nd_controller_pkg.sv
../../rtl/controller/nd_ctrl_timeout.sv
../../rtl/controller/nd_ctrl_tombs.sv
../../rtl/controller/nd_ctrl_displace.sv
../../rtl/controller/nd_ctrl_alloc.sv
../../rtl/controller/nd_ctrl_word.sv
../../rtl/controller/nd_ctrl_live.sv
../../rtl/controller/nd_ctrl_state.sv
../../rtl/controller/nd_controller.sv
fm_controller.sv
fm_weight.sv
fm_timeout.sv
fm_defines.svh
