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
(`dv/top`), with each report compared bit for bit with the C++ reference model
(`dv/model`).

- AXI4-Stream input of one complex 12-bit sample a beat for sixteen carriers,
  taken in every cycle outside reset, with per-carrier AGC, 4-bit
  requantization and slot timing from a frame tick, also off a slot boundary.
- Sample rings of two words plus the 96-chip window in 33 single-port
  256 x 256 SRAMs, with overflow flagged and counted.
- Gateway Gold codes (preferred pair of degree 13), Walsh signatures and the
  QPSK cover of the unique word, with a segment-start table.
- Chip-matched correlation in search and verification: every chip is
  correlated with the mean of the two samples it spans at the hypothesis.
- Search of 192 half-chip hypotheses and 16 signatures per carrier and word
  with 48 lanes, a four-point FHT, block floating point and DPDI, for N_W of
  1024, 2048 and 4096 and M of 128, 256 and 512, scheduled earliest deadline
  first with one job set aside, and every unsearched hypothesis counted.
- Noise estimation with a separate exclusion factor, restart on a level rise,
  and peak selection with merging, sidelobe rejection and ownership
  suppression by absolute position.
- 64 contexts on eight two-accumulator verification lanes, with the
  multi-dwell controller's PTI, MDP and reject endings, a verification
  threshold of its own (XI_VER) for the words after the search, tombstones, timeout,
  duplicate resolution, and displacement of a context that missed a word and
  never passed one when a new candidate finds all 64 live.
- CORDIC frequency estimate from a normalized sum and early-late timing
  estimate, 32-byte reports written
  as two-beat AXI4 bursts with up to 16 outstanding, host ring full and error
  handling, and interrupt coalescing.
- Near-far rules for strong preambles, set per carrier by NEARFAR: a search
  threshold raised by the carrier's previous job and its live contexts, a
  near-far check that ends a context far weaker than one within 192
  half-chips, also in place of its PTI or MDP ending, and a PTI only when the
  CUW statistic also beats the word's Cpre statistic.
- APB4 registers with shadowed per-carrier configuration, an admission check
  at commit, and counters.

## Measured results

Acquisition figures are for the operating point of doc/algorithm.rst: XI_CPRE
5.0, XI_VER 2.5, XI_CUW 5.0, N_MD 3 and NEARFAR 71 at M 256, L 16, R 8 and
5.12 Mcps, with frequency offsets up to 3 kHz. The rows of `make mc`, `make
mc-deep`, `make mc-same-sig-context`, `make mc-noise-nmd` and `make
mc-noise-thresholds` ran with controller rule 2 as specified, comparing the
last word with Th_Cpre. The other Monte Carlo rows ran while rule 2 compared
with Th_ver and have not been run again (see known issues). The noise-free
sidelobe profiles of `make mc-sidelobes` and `make mc-sidelobes-range` do not
depend on the controller.

| Figure | Result | Target | Make target |
|---|---|---|---|
| Ec/N0 at a preamble miss rate of 1e-2 | -21.75 dB fixed point, -21.80 dB floating point | near -21 dB | `make mc` |
| Preamble miss rate at Ec/N0 = -21 dB | 5e-4 (1 miss in 2,000 trials) | | `make mc` |
| Fixed-point loss against floating point at a miss rate of 1e-2 | 0.05 dB | 0.3 dB | `make mc` |
| False reports on noise alone | none in 12,000 word periods (below 4.4e-4 a word and carrier at 99 %) | 1e-3 a word and carrier | `make mc` |
| False reports near one strong terminal at -6, -1 and 0 dB, N_W 4096, M 256, 5.12 Mcps | none in 600 trials a level (below 9.8e-4 a word period at 99 %); 409 and 1,046 at -1 and 0 dB with NEARFAR 0 | 1e-3 a word period and carrier | `make mc-strong-4096-256` |
| False reports near one strong terminal, N_W 4096 M 256 at 2.56 and 1.28 Mcps and N_W 2048 M 128, -6 to 0 dB | none at -1 and 0 dB in 600 trials a level; at -6 dB 3 in 2,400 trials for 4096/256 at 2.56 Mcps and for 2048/128 at 5.12 Mcps (below 5.1e-4 a word period at 99 %) | 1e-3 a word period and carrier | `make mc-strong-4096-256`, `make mc-strong-2048-128`, `make mc-strong-long` |
| False reports near one strong terminal, N_W 4096, M 512, operating thresholds | 8 to 18 in 600 trials at -21 and -6 dB (up to 5.9e-3 a word period at 99 %), none at -1 and 0 dB; 6 in 300 on noise alone | 1e-3 (missed at these thresholds, see known issues) | `make mc-strong-4096-512` |
| The same with the L 8 thresholds of doc/algorithm.rst (XI_CPRE 6.0, XI_VER 2.5, XI_CUW 6.0) | none at -21 to 0 dB at 5.12 and 2.56 Mcps, one MDP at -6 dB at 1.28 Mcps (1.4e-3 at 99 %), none in 1,500 trials on noise alone; miss rate at -21 dB 1.0e-2, 0.17 and 7.2e-2 at 5.12, 2.56 and 1.28 Mcps | 1e-3 a word period and carrier | `make mc-strong-4096-512-l8` |
| False reports near two or three strong terminals at -6 to 0 dB, R 8, 5.12 Mcps, offsets up to the estimator's range, recommended NEARFAR | 4096/256: 1.7e-4 with two and 2.8e-4 with three (99 % upper limits 6.2e-4 and 8.0e-4); 2048/128: 6.3e-4 and 1.1e-3 (1.3e-3 and 1.9e-3); none without noise | 1e-3 a word period and carrier (missed on 2048/128, see known issues) | `make mc-strong-multi-long`, `make mc-strong-multi` |
| False reports on noise alone at N_W 2048, M 128, R 5 with the operating point's thresholds | 1.1e-2 at N_MD 3, 1.3e-3 at N_MD 2, 1.2e-4 at N_MD 1 a word period | 1e-3 a word period and carrier (missed at N_MD 2 and 3, see known issues) | `make mc-same-sig-context` |
| False reports on noise alone at L 16 for R 4 to 16, each at its recommended N_MD (doc/algorithm.rst) | none in about 13,500 word periods at each R (below 3.9e-4 a word period at 99 %) | 1e-3 a word period and carrier | `make mc-noise-nmd` |
| False reports on noise alone with the recommended thresholds of L 32, 16, 8, 4 and 2, R 8, N_MD 3 | at most 3 in 1,500 trials of nine word periods on each combination of N_W and M (below 8.1e-4 a word period at 99 %) | 1e-3 a word period and carrier | `make mc-noise-thresholds`, `make mc-strong-4096-512-l8` |
| Live false contexts per strong terminal | 0.16 to 0.54 on average at L 16, 0.12 to 0.38 at L 8 with its thresholds | at most 1 | `make mc-strong-4096-256`, `make mc-strong-2048-128`, `make mc-strong-4096-512-l8` |
| Miss rate of a terminal at -21 dB near a stronger one on its carrier, NEARFAR 71 | 3.0e-2 to 3.5e-2 at 9 to 11 dB apart, 0.19 at 15 dB, 0.96 at 20 dB (1.25e-2 alone) | none set | `make mc-strong-weak` |
| Live false contexts, 16 carriers of N_W 4096, R 8 | mean 3.9, 99.9th percentile 11 of 64 | well inside 64 | `make mc` |
| Preamble miss rate at Ec/N0 = -19.5 dB | none in 30,000 trials (below 1e-4 at 95 %); 1 in 30,000 at -20 dB | | `make mc-deep` |
| Search cycles per carrier-slot (N_W 1024, M 256) | 4,196 | 4 x (N_W + 25) = 4,196 | `make run-search_cycles` |
| Verification lane cycles per block, mean and maximum with 64 contexts | 58.6 and 73 (76 with the second seed) | 72 (missed, see known issues) | `make run-verify_full64`, `make run-verify_full64_seed2` |
| Worst report latency, 4 carriers, PTI and MDP (1 us write response) | 633 cycles (1.49 us) | 10 us | `make run-top_latency` |
| Worst report latency, preambles first found in words R-2 to R | 652 cycles (1.53 us) | 10 us | `make run-top_late_find` |
| 64 terminals at once on 16 carriers | 64 reports, worst latency 747 cycles (1.76 us) | 64 reports within 10 us | `make run-top_burst64` |
| Envelope, three word periods of 16 carriers at 5.12 Mcps, N_W 4096, R 8, 64 contexts, at the operating point | no dropped hypothesis, no overflow, 64 reports of 64 terminals (32 at -19.5 dB), worst latency 653 cycles (1.54 us) | no drop, no overflow, 10 us | `make run-top_envelope` |
| Carriers at 5.12 Mcps, N_W 4096 and M 128 admitted | 13, the 14th refused | | `make run-back_regs_admission_limit` |
| Estimator throughput | 7.94 cycles per ending | 8 | `make run-back_est_throughput` |
| CORDIC angle error, magnitudes 1 to 2^35 | at most 4 LSB of pi/32768 (model), 3.53 LSB (RTL test) | 4 LSB | `make run-model_cordic_norm`, `make run-back_est_cordic` |
| SRAM in macros | 2,347,648 bits | 2.5 Mbit | `make run-front_ram_macros`, doc/implementation.rst |
| Whole-block synthesis at WC, 2,350 ps | no negative slack, worst +181.5 ps, 783,351 cells, 202,319 um2 with 70 macros (commits 6d304a0 and e48626a, whose RTL differs only in comments) | no negative slack | `make synth` |
| Unit layouts at WC and BC, with hold at its own 20 ps uncertainty | nd_codegen, nd_report_dma, nd_estimator, nd_ingress, nd_noise, nd_scheduler and nd_verify pass with no DRC and no negative slack; the other six have no finished layout after two attempts or more (missed, see known issues) | every unit | `make pnr` |
| Top-level test top_single with unit netlists in the RTL top, netlists flattened by Yosys | passes with nd_verify and nd_search (netlists of the RTL of commit df7de67) and nd_controller (netlist of commit c1d31ba), each alone, and with the other ten in two groups of five (netlists of commit 6d304a0); the whole-block netlist builds but top_single on it would take about 15 hours and has no result | every unit and the block | `make gate-top-units`, `make gate-top-mixed` |
| Reset from unknown state in Icarus, netlists flattened by Yosys | every unit leaves reset with every control output known, ten units on netlists of commit 6d304a0, nd_verify and nd_search of 9e4756d and nd_controller of c1d31ba, whose RTL is unchanged since, and the whole block on its netlist of 6d304a0 | every unit and the block | `make gate` |
| Line and branch coverage of the RTL | 99.1 % and 97.7 %, 28 of 28 cover points (commit 9e13a15) | 90 % | `make coverage` |
| Mutants | 27 killed and m17 proved equivalent by eqy, none survived, m23 and m29 waived (commit 9e13a15) | every one caught or proved, at most two waived | `make mutants` |
| Proofs of ownership, displacement and the controller bound (4 contexts) | 4 of 4 tasks pass, two of them unbounded (commit 9e13a15) | pass | `make formal` |

Release 1.0 is not claimed. Its criteria that are unmet are the layout of
every unit at both corners (seven of thirteen pass), top_single on the
whole-block netlist, the failing top-level test and the open case of a lost
verification block listed in doc/known_issues.rst.

`make pnr` lays seven units out at a reduced size, set by the parameters in
syn/layout_sizes.txt: nd_controller (`CONTEXTS`, `TOMBSTONES`, `CARRIERS`), nd_search
(`LANES`), nd_scheduler (`CARRIERS`), nd_peak (`CANDIDATES`, `CONTEXTS`,
`TOMBSTONES`, `STAT_LANES`), nd_verify (`LANES`, `CONTEXTS`, `CARRIERS`,
`STATE_ROWS`), nd_ingress (`CARRIERS`) and nd_sample_mem (`BANKS`). The others are laid out at full
size. doc/implementation.rst gives the state of every layout.

Nine top-level tests are left out of `make test` to keep CI near its time.
Run them with `make run-top_<name>`: top_churn, top_renew_evict_long,
top_renew_scan and top_renew_scan_pass1 (3.0 million cycles, about 14 minutes
each), top_sidelobe_write (5.0 million cycles, about 9 minutes), top_slow_long
(N_W 2048 and 4096 at 1.28 Mcps and R 16 at the full CAPACITY, 8.6 million
cycles, about 32 minutes), and top_stall_full, top_stop_full and
top_reset_full (0.26 to 0.55 million cycles, one to five minutes). The times
are from a shared 8-core machine.

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, register map, behaviour at the ports |
| doc/algorithm.rst | Codes, arithmetic, rules and report layout, bit for bit |
| doc/design_review.rst | Faults found in the plan, their fixes and the tests that cover them |
| doc/known_issues.rst | Failing tests, missed targets and weaknesses |
| doc/test_plan.rst | Tests, cover points and proofs for every feature and review case |
| doc/implementation.rst | Synthesis, timing and layout on ASAP7 |

The C register header is sw/include/nd_rach_regs.h.

## Running the checks

The test command is

```
make ci
```

which runs these six checks side by side and ends with one line for each:

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation and synthesis builds and on each unit at its reduced layout size, and the Verible format check |
| `make test` | Every unit, model and top-level test, the envelope and the random top-level tests included, ending with an 'N passed, N failed' line |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of context ownership and the controller's bound, one task per job |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the tests |
| `make mutants` | The 30 one-line faults of dv/mutants/mutants.tsv, each on a copy, against its test |

Each target also runs alone. `make ci` puts lint, test, elab, formal and
coverage in one make schedule of `CI_JOBS` jobs, the number of cores by
default, and runs the mutants in a second make of `CI_MUTANT_JOBS` jobs (as
many by default). Each test area's simulators are built once, with assertions
and with line, branch and cover-point coverage, and shared by its tests. Every
test runs once, and its run gives both its result for `make test` and its
coverage data (build/cov/data) for `make coverage`. Run alone, `make coverage`
runs the tests it scores, those of the areas in `COV_AREAS` (every area by
default) less the exclusions of dv/cov/exclusions.txt. An area's simulators are
the variables `<AREA>_SIM` and `<AREA>_<NAME>_SIM` of its tests.mk, built with
the `verilate` function of the Makefile, and the tests first check that every
file two tests need is one of them. Every area build starts at once, the top
level first, except that the back-end and peak builds, whose compilers take 2
to 3 GB each, take turns. The top-level tests start longest first. The mutants
start once the top-level build is done and run at a lower priority, so they
take the cores that the other checks leave idle. The eqy proofs start first,
then the mutants of the units whose mutants take longest. Each mutant copy
builds its simulator without coverage and with one compile job, and ccache
shares the Verilator runtime and the bench C++ among the copies. A check that
fails, does not finish, or cannot find its tool fails `make ci`. In CI on a fresh 8-core machine, with an empty HOME,
`.ci/run` took 1,551 s at commit 62648b9, within the half hour that CI aims
at. With the nine report-path tests added to `make test`, it took 1,570 s
(`make ci` 1,562 s) at commit 9e13a15 in a clean clone with an empty HOME on
an 8-core machine here. With the earlier schedule, which chained the area builds behind the
top-level build, it took 2,055 s at commit adc75ac.

Run alone, `make test`, `make coverage`, `make formal` and `make mutants` take
`TEST_JOBS`, `COV_JOBS`, `FORMAL_JOBS` and `MUTANT_JOBS` jobs. A test that runs
past `TEST_TIMEOUT` seconds (1,800 by default) counts as failed. The logs are
in build/logs, build/cov, build/formal and build/mutants, and build/ci keeps the
output of each check of the last `make ci`.

`.ci/run` installs what these need, checks that every tool is on the path, and
runs `make ci`. Outside CI, `make mc` runs the Monte Carlo study, `make synth`
the synthesis of the whole block, `make pnr` the layout of each unit, `make
gate` the gate-level reset check of every unit netlist and `make gate-top-units`
the top-level test with each unit netlist in turn.
