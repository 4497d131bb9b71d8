# Noddy-RACH

Noddy-RACH acquires long random-access preambles on sixteen carriers of a LEO
satellite gateway. Each carrier's samples are requantized to 4 bits and kept in
an SRAM ring. Once per word period a 48-lane search correlator sweeps 192
half-chip timing hypotheses against 16 signatures with differential
post-detection integration, and the strongest peaks become contexts. An 8-lane
active correlator then follows each context word by word under a multi-dwell
controller, and every preamble that ends in PTI or MDP is written to a host
ring as a 32-byte report over AXI4.

```
              APB4                                       AXI4 write (128-bit)
                |                                                 ^
           +---------+   config, counters                  +-------------+
           | nd_regs |------------------------------+      | nd_report_  |
           +---------+                              |      |    dma      |
                                                    v      +-------------+
 AXI4-Stream +------------+   +---------------+  +-----------+      ^
 ----------->| nd_ingress |-->| nd_sample_mem |  | nd_codegen|  +-----------+
 frame tick  +------------+   +---------------+  +-----------+  |nd_estimator|
                                 |        |         |     |     +-----------+
                                 v        v         v     v           ^
                          +-----------+ +-----------------+    +--------------+
                          | nd_search | |    nd_verify    |<-->| nd_controller|
                          +-----------+ | (8 lanes, 64    |    +--------------+
                                |       |  contexts)      |        ^
                                v       +-----------------+        |
                         +-------------+   +----------+   +---------+
                         | nd_fht_dpdi |-->| nd_noise |-->| nd_peak |
                         +-------------+   +----------+   +---------+
                          nd_scheduler paces the search jobs
```

## Features

Every feature below runs end to end through the ports in the top-level tests
(dv/top), with each report compared bit for bit with the C++ reference model
(dv/model).

- AXI4-Stream input of one complex 12-bit sample a beat for sixteen carriers,
  with per-carrier AGC, 4-bit requantization and slot timing from a frame tick.
- Sample rings of two words plus the 96-chip window in 33 single-port SRAMs,
  with overflow flagged and counted.
- Gateway Gold codes, Walsh signatures and the QPSK cover of the unique word,
  with a segment-start table.
- Chip-matched search of 192 half-chip hypotheses and 16 signatures per
  carrier and word with 48 lanes, a four-point FHT, block floating point and
  DPDI, for N_W of 1024, 2048 and 4096 and M of 128, 256 and 512, scheduled
  earliest deadline first, with every unsearched hypothesis counted.
- Noise estimation with a separate exclusion factor, and peak selection with
  merging, sidelobe rejection and ownership suppression by absolute position.
- 64 contexts on eight verification lanes under the multi-dwell controller:
  PTI, MDP and reject endings, tombstones, timeout, duplicate resolution,
  displacement, and a running reject that hands a preamble still running at
  a false context's cell back to the search.
- Near-far rules for strong preambles, set per carrier by NEARFAR.
- Non-coherent combining of two polarizations on carriers 2k and 2k+1 taken
  as a pair, with one configuration, one set of contexts and one stream of
  reports for the pair, and the order of its beats checked and counted.
- CORDIC frequency and early-late timing estimates, and 32-byte reports
  written as two-beat AXI4 bursts with up to 16 outstanding, host ring full
  and error handling, and interrupt coalescing.
- APB4 registers with shadowed per-carrier configuration, an admission check
  at commit, and counters.

## Measured results

Acquisition figures are for the operating point of doc/algorithm.rst: XI_CPRE
5.0, XI_VER 2.5, XI_CUW 5.0, N_MD 3 and NEARFAR 71 at M 256, L 16, R 8 and
5.12 Mcps, with frequency offsets up to 3 kHz. doc/algorithm.rst gives the
near-far studies and the recommended settings for each L and R, and
doc/implementation.rst the synthesis, layout and gate-level runs in full. The
last column gives the commit that each figure was measured on, where it was
recorded.

| Figure | Result | Target | Make target | Commit |
|---|---|---|---|---|
| Ec/N0 at a preamble miss rate of 1e-2 | -21.75 dB fixed point, -21.80 dB floating point | near -21 dB | `make mc` | not recorded |
| Preamble miss rate at Ec/N0 = -21 dB and -19.5 dB | 5e-4 (1 in 2,000 trials); none in 30,000 trials (below 1e-4 at 95 %) | | `make mc`, `make mc-deep` | not recorded |
| Fixed-point loss against floating point at a miss rate of 1e-2 | 0.05 dB | 0.3 dB | `make mc` | not recorded |
| False reports on noise alone at the operating point | none in 12,000 word periods (below 4.4e-4 a word period and carrier at 99 %) | 1e-3 a word period and carrier | `make mc` | not recorded |
| False reports on noise alone at the recommended N_MD of each R (L 16) and the recommended thresholds of each L (R 8) | none in about 13,500 word periods at each R (below 3.9e-4 at 99 %); at most 3 in 1,500 trials on each N_W and M (below 8.1e-4 at 99 %) | 1e-3 a word period and carrier | `make mc-noise-nmd`, `make mc-noise-thresholds` | not recorded |
| False reports on noise alone outside the recommendations, N_W 2048, M 128, R 5, N_MD 3 | 1.1e-2 a word period | 1e-3 (missed, see known issues) | `make mc-same-sig-context` | not recorded |
| False reports near one strong terminal at -6 to 0 dB, L 16, recommended NEARFAR | none at -1 and 0 dB in 600 trials a level, 3 in 2,400 trials at -6 dB (below 5.1e-4 a word period at 99 %) | 1e-3 a word period and carrier | `make mc-strong-4096-256`, `make mc-strong-2048-128`, `make mc-strong-long` | not recorded |
| False reports near two or three strong terminals, R 8, 5.12 Mcps | 4096/256 below 8.0e-4 at 99 %; 2048/128 1.1e-3 with three (upper limit 2.0e-3) | 1e-3 a word period and carrier (missed on 2048/128, see known issues) | `make mc-strong-multi-long` | not recorded |
| Live false contexts, 16 carriers of N_W 4096, R 8 | mean 3.9, 99.9th percentile 11 of 64 | well inside 64 | `make mc` | not recorded |
| Envelope, three word periods of 16 carriers at 5.12 Mcps, N_W 4096, R 8, 64 contexts | no dropped hypothesis, no overflow, 64 reports of 64 terminals, worst latency 654 cycles (1.54 us) | no drop, no overflow, 10 us | `make run-top_envelope` | f28e391 in `make ci` |
| Worst report latency, 64 terminals at once on 16 carriers (1 us write response) | 748 cycles (1.76 us) | 10 us | `make run-top_burst64` | f28e391 in `make ci` |
| Search cycles per carrier-slot (N_W 1024, M 256) | 4,196 | 4 x (N_W + 25) = 4,196 | `make run-search_cycles` | f28e391 in `make ci` |
| Search cycles per pair job (N_W 1024, M 256) | 8,392.0, 1,049.0 a pass | 8 x (N_W + 25) = 8,392 | `make run-search_pair_cycles` | fd0e0c8 |
| Waits of caught-up paired blocks beside 8 late paired contexts | picked blocks at most 150 cycles (8,567 blocks), secondary blocks on the same lane at most 215 (8,568) at N_W 4096; 156 and 226 at N_W 1024 | 1,262 and 1,411 cycles | `make run-verify_pair_lastword`, `make run-verify_pair_lag1024` | 0e82206 |
| Late find on pairs, 8 paired contexts created 0.8 word into word 1 beside 24, N_W 4096 | caught up 45,357 cycles after creation, 22,637 cycles before the last chip of the unique word; last word statistic at most 204 cycles after its last sample | | `make run-verify_pair_lastword` | 0e82206 |
| Pair envelope, eight pairs at 5.12 Mcps, N_W 4096, R 8 | 32 reports of 32 terminals, no dropped hypothesis, no overflow, worst latency 713 cycles (1.68 us), mean 670 cycles | no drop, no overflow, 10 us | `make run-top_pair_envelope` | 6596e66, run alone |
| Worst report latency of late finds on pairs | 724 cycles (1.70 us) worst, 673 mean, over 32 reports; the test fails its truth check on the 8 late terminals (see known issues) | 10 us | `make run-top_pair_late_find` | 6596e66, run alone |
| Verification lane cycles per block | mean 59.6, longest 74 and 77 with 64 contexts; 104 with ring writes every other cycle; 149 in the round-robin tests | 72 (missed, see known issues) | `make run-verify_full64`, `make run-verify_full64_seed2`, `make run-verify_modes`, `make run-verify_rr_together` | f28e391 in `make ci` |
| Estimator throughput | 7.94 cycles per ending | 8 | `make run-back_est_throughput` | f28e391 in `make ci` |
| SRAM in macros | 2,368,128 bits in 75 macros, counted from the wrappers' tiling of each memory (the release RTL has 2,347,648 bits in 70) | 2.5 Mbit | `make run-front_ram_macros` | d116367 in `make test` |
| Whole-block synthesis at WC, 2,350 ps, unit boundaries kept | no negative slack, worst +421.4 ps, 854,598 cells, 212,338 um2 with 75 macros | no negative slack | `make synth` | 20c20f5 |
| Unit layouts at WC and BC, routed, with the input delays referred to a register clock pin | all thirteen units pass (no router violation, no unrouted net, worst WC setup +37.0 ps and hold +21.6 ps, worst BC hold +0.4 ps); twelve on the RTL of main, nd_sample_mem on the release RTL, which main leaves unchanged for the unit | every unit | `make pnr` | 37e67fa for nd_search, nd_noise, nd_fht_dpdi, nd_peak and nd_controller, 5bb406d for nd_verify, 4948f08 for nd_codegen, 260c94b for nd_scheduler, 23dd2a0 for nd_ingress, 72f5329 for nd_report_dma, nd_regs and nd_estimator, 09b4b29 for nd_sample_mem |
| Top-level test top_single with unit netlists in the RTL top | passes with every unit netlist of the release RTL, in five groups of one to four units, with the nd_sample_mem netlist of the release RTL alone, with the netlists of five units of 23dd2a0 together, and with the nd_scheduler netlist of 20c20f5 alone; not run on the whole-block netlist (about 15 hours) | every unit and the block | `make gate-top-mixed`, `make gate-top-units` | 64299b3 for the groups, 4f90eed for nd_sample_mem, 23dd2a0 for the five units, 20c20f5 for nd_scheduler alone |
| Reset from unknown state in Icarus | every unit netlist and the whole-block netlist of the release RTL, and the netlists of nd_report_dma, nd_regs, nd_scheduler, nd_estimator and nd_ingress on main, leave reset with every control output known | every unit and the block | `make gate` | 20c20f5 for nd_scheduler, 23dd2a0 for the other four units on main, 0595055, 64299b3 and 87a4060 for the units whose RTL has not changed since, 4f90eed for nd_sample_mem, f2c030d for the block |
| Line and branch coverage of the RTL | 99.3 % and 98.2 %, 49 of 49 cover points | 90 % | `make coverage` | 44a42b5 in `make ci` |
| Mutants | 32 of 35 killed and m17 proved equivalent by eqy, none survived, m23 and m29 waived | every one caught or proved, at most two waived | `make mutants` | 44a42b5 in `make ci` |
| Proofs of ownership, displacement, the live weight and the controller bound (4 contexts), and of the peak ranking's release when a restart cancels it (2 candidates, 2 lanes) | 8 of 8 tasks pass, four unbounded (induction depths 8, 8, 12 and 10), four bounded (depths 20, 20, 40 and 40) | pass | `make formal` | 44a42b5 in `make ci` |

`make pnr` lays the block out unit by unit from one configuration
(syn/config.mk) and one constraint file (syn/constraints.sdc). Eight units
are laid out at a reduced size set by the count parameters of
syn/layout_sizes.txt: nd_controller (`CONTEXTS`, `TOMBSTONES`, `CARRIERS`),
nd_search (`LANES`), nd_scheduler (`CARRIERS`), nd_peak (`CANDIDATES`,
`CONTEXTS`, `TOMBSTONES`, `STAT_LANES`), nd_verify (`LANES`, `CONTEXTS`,
`CARRIERS`, `STATE_ROWS`), nd_ingress (`CARRIERS`), nd_regs (`CARRIERS`) and
nd_sample_mem (`BANKS`). The others are laid out at full size, and the
full-size block is synthesized and timed by `make synth`. `make pnr` fails if
any unit misses a check of doc/implementation.rst ("Running the flow"), and
`make synth` fails on a negative slack at WC. The units are laid out one after
another, so `make pnr` takes about 12 hours on a shared 8-core machine, the
sum of the unit runs of doc/implementation.rst. Run `make pnr
ND_UNITS="<unit> ..."` to lay out some units only.

## Release

Release 1.0 is the RTL of commit f2c030d. The figure rows above give the
commit that each was measured on, where it was recorded. The synthesis row
and the layouts of every unit are of the RTL of main. The
gate-level figures of every unit but the five named below were measured on
the release RTL or on earlier RTL identical for the unit.
What the release carries as open items is in
doc/known_issues.rst. top_single on the whole-block netlist has not been
run, because it needs about 15 hours.

Release 1.0 carries five faults that are mended on main. A legal RING_SIZE
write left the DMA on the old ring size, so reports went to slots outside the
ring or behind RING_RD. A RING_SIZE or RING_BASE write with bursts in flight
let RING_WR pass slots that were never written, and main refuses such a write
(doc/interface.rst, "Reports and the host ring"). The verification engine
compared chip positions across the wrap of a carrier's 32-bit chip count,
about every 14 minutes at 5.12 Mcps, and dropped or lost the blocks of
contexts live at the wrap. Main compares them modulo 2^32. After a frame tick
that moved the slot timing, each further moved tick before the new slot 0 added
192 to DROPPED_HYPS, and a tick in a slot whose job had found no free entry
could drop the job of the slot before it. Main drops and counts only the job of a slot in
progress (doc/interface.rst, "Frame tick"). Four places acted on a carrier's
old run for a cycle after its restart. A candidate released in the cycle of its carrier's restart made a
context after it, the drops of a release cancelled by a restart were counted,
a search pass issued in the cycle after a restart could start a job of the old
run that never ended (its job state then held until reset) or send statistics
that stalled the search, and a word end in the cycle of a restart replaced
another carrier's tombstone when all 64 were placed. Main discards each of
these from the restart cycle on.

The block pairs carriers. Carriers 2k and 2k+1 can be taken as the two
polarizations of one beam, as doc/interface.rst and doc/algorithm.rst
("Paired carriers") specify. In the model (`make mc-pair`, commit c9dd8fc) a
pair needs 1.48 dB less Ec/N0 per branch than one branch at a miss rate of
1e-2 with an even split, loses 0.07 dB in fixed point, and gave no false
report in 12,000 word periods at the recommended thresholds. Of the units
that pairing changed, nd_regs, nd_scheduler, nd_estimator and nd_ingress are
checked at gate level on the RTL of main (20c20f5, 23dd2a0 and 72f5329), as is
nd_report_dma. nd_search, nd_fht_dpdi,
nd_noise, nd_peak, nd_verify and nd_controller have not been run at gate
level on main, so their gate-level rows above are of the release RTL.

## Running the checks

The test command is

```
make ci
```

which runs these six checks side by side and ends with one line for each.
doc/implementation.rst describes how CI schedules them.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation and synthesis builds and on each unit at its reduced layout size, a check of each unit for input-to-output paths (`make lint-ports`), and the Verible format check |
| `make test` | Every unit, model and top-level test, ending with an 'N passed, N failed' line |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of context ownership, the live weight, the controller's bound and the peak ranking's release when a restart cancels it |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the tests |
| `make mutants` | The 35 one-line faults of dv/mutants/mutants.tsv, each on a copy, against its test |

A single test runs with `make run-<area>_<name>` (for example `make
run-top_single`, with `TOP_SEED` for the random top-level tests), and `make
list-tests` names them all. Outside CI, `make mc` runs the Monte Carlo study,
`make synth` the synthesis of the whole block, `make pnr` the layout of each
unit (`scripts/orfs.sh pnr <unit>` for one), `make gate` the gate-level reset
check of every unit netlist, and `make gate-top-units` and `make
gate-top-mixed` the top-level test with unit netlists in the RTL top.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, register map, behaviour at the ports |
| doc/algorithm.rst | Codes, arithmetic, rules and report layout, bit for bit |
| doc/design_review.rst | Faults found in the plan, their fixes and the tests that cover them |
| doc/known_issues.rst | Failing tests, missed targets and weaknesses |
| doc/test_plan.rst | Tests, cover points and proofs for every feature and review case |
| doc/implementation.rst | Synthesis, timing, layout, gate level and CI on ASAP7 |

The C register header is sw/include/nd_rach_regs.h.
