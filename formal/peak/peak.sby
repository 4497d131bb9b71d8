# Peak release proofs
#
# Release, the ranking at 2 candidates and 2 lanes under a model of the job states of nd_peak:
# k-induction at depth 10 and a bounded check at depth 40. The lists and descriptors are mapped
# to flip-flops (memory_map), because as solver arrays they made each step take minutes.
[tasks]
release_bmc release
release_prove release

[options]
release_bmc: mode bmc
release_bmc: depth 40
release_prove: mode prove
release_prove: depth 10

[engines]
release_bmc: smtbmc yices
release_prove: smtbmc yices

[script]
release: read_slang -DFORMAL -DSYNTHESIS --single-unit --top fm_rank nd_pkg.sv nd_peak_pkg.sv nd_peak_rank.sv fm_defines.svh fm_rank.sv
release: prep -top fm_rank
release: memory_map

[files]
../../rtl/pkg/nd_pkg.sv
../../rtl/peak/nd_peak_pkg.sv
../../rtl/peak/nd_peak_rank.sv
../controller/fm_defines.svh
fm_rank.sv
