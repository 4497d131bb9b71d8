Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses found in the design. A failing test named here is also listed
in dv/known_failures.txt, so that ``make test`` reports it without failing.

Failing tests and surviving mutants
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``top_running_pair``
     - The first of two terminals of one signature at one cell goes
       unreported, in the block and in the model alike. The cause is the
       weakness "Running reject and a second terminal at one cell" below.
   * - Two mutants waived
     - m23 (the reset value of a peak job's quiet flag, which is cleared at
       every job start before it is read) and m29 (a loop in nd_ingress that
       runs one pass past the last carrier). Both reasons are in
       dv/mutants/mutants.tsv. m17 is proved equivalent by eqy, which now maps memories to
       flops on both sides before it partitions the design.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Combining of two polarizations
     - Paired carriers are specified in doc/interface.rst ("Paired
       carriers") but not built. The block keeps every carrier single, and
       that section gives what software sees at the new bits and addresses
       today.
   * - Frequency-bin search, channel-estimate handoff, clock gating of idle
       lanes and strong-preamble cancellation
     - Later hardware of the requirements, neither specified nor built.

Missed targets and checks not yet met
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout
     - ``make pnr`` lays the block out unit by unit. With the input delays
       referred to a register clock pin and the reset masks of outputs set
       false, eleven units pass on the release RTL with no router violation,
       no unrouted net and no negative setup or hold slack at WC and BC:
       nd_search and nd_peak (commit 531ddef), nd_report_dma, nd_regs and
       nd_controller (commit 4927990), nd_codegen (commit 4eb1a4e),
       nd_fht_dpdi (commit 37303e9), nd_estimator and nd_ingress (commit
       4be63b1), nd_sample_mem with its read register (commit 09b4b29) and
       nd_noise (the RTL of commit f28e391), as doc/implementation.rst gives
       under "Layouts with the referred input delays". This miss stands for
       release 1.0 for the other two.

       * nd_scheduler passed only with the earlier absolute port delays
         (commit e48626a), and has not been laid out again with the referred
         ones, for lack of machine time.
       * nd_verify has no layout of the release RTL after two attempts at
         its reduced size (36,797 cells after synthesis), and passed only
         with the earlier absolute port delays on its RTL before the discard
         of a restarted carrier's blocks, at commit 6d304a0. Both attempts
         stopped in detailed placement (DPL-0036), before any timing after
         placement or routing. At the shared 40 % utilization (commit
         b0551be, whose RTL is that of the release) one leaf buffer of the
         clock tree could not be legalized in clock tree synthesis. At 35 %,
         a setting that was not kept, three input buffers and two other
         cells could not be legalized after the resizer. The 12 macros of
         the unit are placed by the flow's macro placer on a die of about
         150 um, and where the failing cells lay was not examined. Best
         figure: placed and its clock
         tree built at 40 %, with one cell left unplaced. A fixed macro
         placement, as nd_sample_mem has, was not tried.
   * - Input-to-output paths under the referred input delays
     - The input delays are referred to a register clock pin of the unit,
       while the output delays stay absolute, so a path from an input port to
       an output port with no flop between keeps 2,350 - 50 - 940 - 940 ps
       less the unit's clock insertion delay (about 397 ps at WC in
       nd_sample_mem), which leaves 23 ps. The grants of nd_sample_mem were
       such paths and had -75.1 ps after its global route. They are now formed
       by nd_smem_arb, combinational glue in nd_rach_top that is not laid out
       as a unit, and nd_sample_mem registers them as inputs, so nd_search and
       nd_verify are unchanged (doc/implementation.rst, "Sample memory
       arbitration", which gives the figures). Synthesized alone at commit
       e66ff06 (``scripts/orfs.sh synth nd_sample_mem``, at 33 banks and at
       12), the unit has no path from an input port to an output port in
       OpenSTA. The arbiter is timed only in the whole-block synthesis (``make
       synth``), which has no negative slack at commit f2c030d.

       ``make lint-ports`` checks all 13 units of scripts/orfs.sh for such
       paths at full size. Nine have none. It found ``i_rst_n`` reaching
       eight outputs through the reset masks of nd_report_dma, nd_estimator,
       nd_ingress and nd_regs (the table is in doc/implementation.rst). Those
       paths need no timing, and syn/constraints.sdc sets every path from
       ``i_rst_n`` to an output false, for the reason given there. The check
       accepts these paths only because syn/port_paths.txt lists them, each
       with its reason.
   * - Gate-level check
     - The gate-level builds flatten each netlist onto the cell functions of
       the ASAP7 Liberty files with Yosys. The Icarus checks run on a copy of
       each netlist whose flops dv/gate/icarus_flops.py, a text rewrite of the
       project's own, gathers into banks, because Icarus compiles a flat
       netlist in a time that grows with its square. That script is checked
       only by the three runs that doc/implementation.rst names.
       Every unit netlist of the release RTL (commit f2c030d) leaves reset
       from unknown state with every control output known (``make
       gate-<unit>``). The netlists of the units other than nd_sample_mem
       were checked at commits 0595055, 64299b3, e033aa0, 87a4060 and
       e66ff06, and their RTL has not changed since. top_single passes with
       every unit netlist in the RTL top, in groups of one to four units in
       the RTL top of commit 64299b3 (``make gate-top-mixed``), and with the
       nd_sample_mem netlist with its read register alone in the RTL top of
       commit 4f90eed, whose RTL is that of the release (``make
       gate-nd_sample_mem`` and ``make gate-top-units
       GATE_TOP_UNITS=nd_sample_mem``).
       No other unit netlist except that of nd_controller was run alone in
       top_single, and no other top-level test was run on a netlist.
       The whole-block netlist of the release RTL (commit f2c030d) has no
       negative slack at WC in ``make synth`` (776,113 cells, 42 min, 3.8 GB)
       and leaves reset from unknown state with every control output known
       (``make gate-nd_rach_top``, 5 min 23 s, 7.7 GB).
       top_single on the whole-block netlist of commit 6d304a0 converts in
       Verilator (10 min 13 s, 9.04 GB) and compiles, but it reached cycle
       4,068 of 736,882 in 293 s and was stopped, so it has no result.
       At that rate it needs about 15 hours.
       ``make gate-back`` passes on the nd_estimator and nd_report_dma
       netlists, without the bench's check of the CORDIC input, which reads
       an instance that a netlist does not have. ``make gate-search`` passes
       on the nd_fht_dpdi netlist and ``make gate-front`` on the nd_sample_mem
       netlist.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Description
   * - Displacement under churn
     - ``make run-top_churn`` (16 envelope carriers on noise at XI_CPRE 0x38
       for 14 word periods, four preambles at -12 dB) gave 693 displacements
       and 97 dropped candidates in the model, counters equal to the model's,
       no dropped hypothesis, overflow or dropped report, and a worst report
       latency of 628 cycles. Displacements are counted only by the model,
       because REJECTS counts every reason together. The verification budget
       has not been recomputed on paper for contexts created by displacement.
   * - False reports near strong preambles
     - The near-far rules of doc/algorithm.rst remove most false reports from a
       strong terminal's own sidelobes. A sidelobe context whose word end comes
       before the strong context's first word end, and would end in PTI or MDP,
       is compared with the near-far values of the live contexts in reach and
       ends as a near-far reject (``model_nearfar_ending``,
       ``controller_nearfar_ending``). With it the study gives no false report at
       -1 and 0 dB on N_W 4096 (M 256 and M 512) and on N_W 2048 with M 128, at
       every chip rate (600 trials a level). Three gaps remain. At -6 dB,
       ``make mc-strong-long`` gives 3 reports in 2,400 trials for 4096/256 at
       2.56 Mcps and 3 for 2048/128 at 5.12 Mcps (5.1e-4 a word period at 99 %,
       within 1e-3, with rule 2 comparing with Th_Cpre). They are the terminal's own signature 2.7 half-chips away at
       0.066 of its level, which neither convergence (different signatures only)
       nor a tombstone (2 half-chips) ends, and sidelobes at 0.04 to 0.06 of its
       level on 2048/128, above the NEARFAR scale. N_W 4096 with M 512 (L 8) misses
       1e-3 at -21 and -6 dB at the operating point's thresholds, which are sized
       for L 16 (8 to 19 false reports in 600 trials, up to 5.9e-3 a word period,
       and 6 in 300 on noise alone, ``make mc-strong-4096-512``). With the L 8
       thresholds of doc/algorithm.rst it gives none at 5.12 and 2.56 Mcps and one
       MDP at -6 dB at 1.28 Mcps (1.4e-3 at 99 %), a context of the terminal's own
       signature created after the strong context had ended, so nothing is left to
       compare it with. Those thresholds raise the miss rate at -21 dB to 3.3e-3,
       0.15 and 4.8e-2 at 5.12, 2.56 and 1.28 Mcps
       (``make mc-strong-4096-512-l8``). A terminal at or past the window edge (96 to 110
       chips) gives 296 and 602 false reports in 300 trials at -1 and 0 dB
       (0.11 and 0.22 a word period, against the specification's 1e-3), and
       one at exactly 96 chips 53 and 100 (2.0e-2 and 3.7e-2), because its
       context at h 191 holds a quarter of its peak or less (``make
       mc-strong-edge``).
   * - Several strong terminals on one carrier
     - The recommended NEARFAR is twice the largest sidelobe ratio of one
       terminal at offsets up to 3 kHz. Over the estimator's range of
       ±1/(2·M·Tc) the ratio grows to 1.21 % on N_W 4096 with M 256 and to
       2.68 % on N_W 2048 with M 128. The recommended values still lie above
       it, with a margin of 1.44 and 1.16 instead of 2, and of 1.07 on N_W
       1024 with M 256 (``make mc-sidelobes-range``, ``make
       mc-sidelobes-range-other``). At R 8, two or three terminals at -6 to
       0 dB with offsets over that range give 2.8e-4 false reports a word
       period with three terminals on 4096/256 (99 % upper limit 8.0e-4), and
       on 2048/128 6.3e-4 with two and 1.1e-3 with three (upper limits 1.3e-3
       and 2.0e-3), against the limit of 1e-3 (``make mc-strong-multi-long``).
       With offsets within ±3 kHz three terminals
       give upper limits of 5.3e-4 and 9.7e-4 (``make mc-strong-multi-3k``). The same trials without noise
       give none at any NEARFAR above 0, so it is noise that lifts cells of
       the terminals' sidelobes and cross-correlations past the near-far
       rules. Most of these reports end in PTI within four words, with no
       passed word and a CUW statistic that noise has lifted as well. NEARFAR
       99 and 220, twice the ratio over the whole range, bring the upper
       limits with three terminals to 3.0e-4 and 7.1e-4, and raise the miss
       rate of a terminal at -12 dB near them from 0.04 to 0.05 on 4096/256
       and from 0.08 to between 0.20 and 0.25 on 2048/128 (``make
       mc-strong-multi MULTI_WEAK=-12``). No false report is a context
       within 2 half-chips of a later terminal's position.
       The strong terminals themselves are missed at every NEARFAR, 0
       included. ``make mc-strong-multi-long`` misses 3 of 4,800 with three
       terminals on 2048/128 (2 at NEARFAR 220 and 254), and ``make
       mc-strong-multi-3k`` one of 4,800 on each carrier. Those trials of
       2048/128 at NEARFAR 127 and of 4096/256 within ±3 kHz at NEARFAR 71
       were run again with a copy of ``nd_mc`` that prints each missed
       terminal, which no make target keeps. Three of the four lie 0.5 to 1.7
       half-chips from a terminal of another signature that is 2.5 to 5.3 dB
       stronger, inside the 2 half-chips of the convergence rule, and have no
       report. How their contexts ended was not recorded. The fourth (-4.9 dB,
       -18.5 kHz, first word in slot 2) is reported 2.4 half-chips away, in
       MDP with slot 0, by a context created before it started, and that
       report counts as a false one. The same copy built with the Th_ver form
       of rule 2 misses the first three but not the fourth, and gives 19
       false reports instead of 20 on that 2048/128 run, so the fourth miss
       comes with the change to Th_Cpre.
       Two random scenarios outside ``make test`` give one false report each,
       in the block and in the model alike. ``make run-top_random_1
       TOP_SEED=12`` gives a PTI at word 1 (CUW statistic 202,626, no passing
       word) on carrier 10 (N_W 2048, M 512, R 7, N_MD 1, NEARFAR 104), 59.5
       chips from a -1.7 dB terminal that starts in slot 1 with four others on
       the carrier within 82 chips of it. It has the pattern of most false
       reports of the study, a PTI with no passed word.
       ``make run-top_random_2 TOP_SEED=13`` gives an MDP (PW 2, MD 3, Cpre
       level 109,892) on carrier 8 (N_W 2048, M 128, R 5, N_MD 3, NEARFAR
       127). ``make mc-same-sig-case`` replays it in the model. The sidelobes
       of both sig 9 terminals and of a 0 dB sig 15 terminal add at the cell
       to 2.6 % of the strongest terminal's statistic without noise, noise
       lifts its one passed word to 4.95 %, and the report goes away without
       any one of the three, without noise or at 0 Hz (algorithm
       specification, "Several strong terminals near one cell"). The first
       scenario has not been replayed, so how much of its statistic comes from
       each terminal and from noise has not been established.
   * - False reports at R 5 with N_MD 3
     - With the operating point's thresholds on N_W 2048, M 128, R 5 and
       N_MD 3, an MDP ending needs one passed word among words 1 to 4. The
       model gives 1.1e-2 false reports a word period on noise alone (upper
       99 % confidence limit 1.4e-2), ten times the limit of 1e-3 that holds
       at R 8. N_MD 1 meets it (1.2e-4, upper 99 % confidence limit 8.8e-4)
       and raises the misses of a terminal
       at -19 to -16 dB from 1 to 14 in 1,000 (``make mc-same-sig-context``).
       N_MD 3 at R 5 lies outside the recommended configurations of the
       algorithm specification.
       The random top-level tests give carriers of L 16 N_MD 3 with R from 4
       to 7, and the false MDP of ``top_random_2`` at TOP_SEED=13 is of this
       kind (PW 2, MD 3).
   * - Running reject and a second terminal at one cell
     - Controller rule 2 ends a context as a running reject when its word R
       passes Th_Cpre without the CUW rule. Two terminals of one signature at
       one cell, the second starting about three words after the first and
       at least as strong, give one report where they gave two before the
       rule, because the second terminal's word ends the first one's context
       running (doc/design_review.rst, "Review of the running reject").
       ``top_running_pair`` (``make run-top_running_pair``) places such a pair
       on three carriers at the operating point, with terminal A at -6 dB and
       terminal B at -3 dB starting 2, 3 and 4 words after it. On each carrier
       the CUW statistic of A's word R, which holds A's CUW and a word of B,
       is about half its Cpre statistic, so A's context ends running and the
       only report is B's PTI from slot 9. The block and the model agree, and the test fails
       because A is not reported. In a model study (``make mc-running-pair``,
       dv/model/README.rst, "Rule 1 with a ratio"), rule 1 with four times
       the CUW statistic against the Cpre statistic reports both terminals at
       lags of 3 to 5 words in every trial and leaves every figure of ``make
       mc`` unchanged. At a lag of 2 it reports A alone, because B's
       remaining words fall inside A's tombstone. It was specified and built
       for a while and then withdrawn, because ``make mc-strong-4096-512
       CUW_SHIFT=2`` and ``make mc-strong-4096-512-l8 CUW_SHIFT=2`` each
       report one terminal at -21 dB twice in 600 trials, an ordinary word
       that passed Th_CUW on noise having ended its context in PTI before a
       neighbouring context reported the unique word. A factor applied only
       at word R with the Cpre statistic above Th_Cpre has not been studied.
   * - Random seeds outside ``make test``
     - Of 27 runs of the random top-level tests at TOP_SEED 20 to 27, 19
       passed. random_2 at 25, random_3 at 24 and 26 and the second error of
       random_2 at 27 are false reports near strong terminals, in the block
       and in the model alike (the row above). random_3 at 24 is on an L 2
       carrier, which the near-far study does not cover, and random_3 at 26
       is 2.4 half-chips from a terminal of another signature, just outside
       the reach of the convergence check. random_2 at 20 and 22 and random_3
       at 25 failed because the benches placed the terminals of a
       reconfigured carrier after a gateway code change with the old R and
       WINDOW_OFFSET, so that they were never expected. With that bench fault
       fixed, the three pass, and ``top_random_2`` at its default seed, whose
       carrier 12 had the same fault, now expects and finds those terminals.
       Its carrier 1 failed while a false context could hold a preamble's
       position, and passes with the running reject of the controller rules.
       Two of the 27 runs have been fixed since. random_4 at 24 now passes,
       and random_2 at 27 fails only on its false report.
   * - Noise field and queued search jobs
     - The model completes a search job once its samples are in and flags a
       noise race only within 4,000 cycles. At the least admitted CAPACITY
       the jobs of carriers with one window timing can wait about 17,000
       cycles, and a report that ends in that wait holds the earlier noise
       estimate. The report-path tests give the model that wait
       (set_search_latency).
   * - Disable committed to a stopped carrier
     - A commit of an enabled carrier takes effect at its next slot boundary,
       so a commit (a disable too) of a carrier whose samples have stopped
       stays pending, and every later CFG0 to CFG3 write to it is refused
       with PSLVERR. Clearing CTRL.ENABLE or resuming its samples releases
       it.
   * - Tombstone expiry scan
     - Expiry is found by a scan, up to 67 cycles after the chip count passes
       it.
   * - Candidate release held off
     - While a candidate waits for an ended context to be freed, the
       controller holds its candidate ready low, which can last hundreds of
       cycles when many reports wait for the estimator. If it stays low for
       about one word (N_W cycles), the peak manager cuts the release short
       and counts the rest as dropped candidates.
   * - Reject reason not visible
     - The reason of a reject (missed, running, timeout, reconfigured,
       disabled, duplicate, near-far, displaced) is kept inside the
       controller. REJECTS counts
       every reason together.
   * - Verification block cost
     - With chip-matched correlation a block at an even hypothesis reads a
       third ring word more often, and blocks whose segments end together
       queue for the one segment-end stage. A block costs 59.6 lane cycles on
       average and at most 77 with 64 contexts, 104 with ring writes about
       every other cycle and 149 where the segment ends of 20 contexts meet
       (algorithm specification, "Verification worst case"). That is past
       the 72 cycles that the design was sized for and past 120, so a
       caught-up block can wait up to 1,262 cycles. The ring margin left at
       every N_W and chip rate is still positive at CAPACITY 332. Below CAPACITY 332 a round of 64 segment
       ends no longer fits in a block period and is late by up to 1,192
       cycles. With 64 contexts created at the latest lag that the
       specification derives, 1,145 chips after the first chip of word 1 at
       N_W 1024 and 5.12 Mcps where the margin is least, the longest wait of
       a ready block is 93,685 cycles (1,128 chips) and no block is dropped
       (``make run-verify_worst_lag``).
   * - End of a stream in a search job
     - The model completes a search job a fixed number of chips after its
       samples are in (``set_search_latency``), while the block completes it
       in cycles. The run end of the top-level harness extends each stream
       with noise to the chip where the model completes that job (test plan,
       "Run end"), once per carrier. Where the model's search latency is a
       word or more, the added chips also bring in the next job's samples,
       and only the block runs that job. A context that it creates is then
       rejected when CTRL.ENABLE is cleared, one REJECTS more than the model.
       The harness prints a line when this happens. A stream that a test
       stops in the middle of its run is not extended, nor are the streams
       of ``top_ring_full`` and the port tests, which have no run end, and
       such tests pass only while that job releases no candidate.
   * - Model and races
     - The model counts its timeout in chips and does not model scheduler
       drops. It flags events within 4,000 cycles of each other whose order
       the specification leaves open, and the top-level tests then compare
       the flagged report words, reports and counters loosely, as listed in
       the test plan. On a flagged carrier the harness prints DETECTS, MDPS,
       REJECTS and DROPPED_CANDS next to the model's values. Only
       ``top_envelope``, ``top_burst64`` and ``top_random_1`` to
       ``top_random_4`` then compare them with a range derived from the
       flagged events, which on a busy carrier can be wider than the count
       itself. DETECTS and MDPS are still checked against the reports read
       from the ring.
   * - Unspecified orders
     - The specification does not give the order in which the word ends of
       two converging contexts of one carrier reach the convergence check,
       nor whether a beat taken in the cycle of a GOLD_CODE write or of a
       commit to a disabled carrier belongs to the old or the new run.
   * - Expected terminals
     - The exactly-once check expects a report from every terminal 7.5 dB
       above a computed crossing level, which rests on 4.5 sigma of the
       model's word statistics (``make run-top_levels``), or at the level of a
       sure report from the preamble study of ``make mc``. The second applies
       only to carriers with at least 16 segments a word, R of at least 8,
       N_MD of at least 3 and thresholds no higher than the operating point's.
       The study measured it at the operating point only, and on other such
       carriers it is moved by the crossing level, which ``make
       run-top_levels`` checks in sigmas of the word statistics, not in a
       miss rate. In most directed tests no terminal
       meets either level, so there the check finds double reports but cannot
       find a missing one. ``top_burst64`` (N_W 1024, R 4) is expected by the
       first rule only, and of the random tests only the even seeds without
       a gateway code change leave room for a carrier that has a sure level.
       On a carrier with NEARFAR above 0 a terminal is expected only when its
       level is at least 7.5 dB above that of every other terminal of the
       carrier less 10·log10(4096/NEARFAR), whatever their positions, from
       the other's first chip to one word after its end. This follows the
       near-far cost of doc/algorithm.rst and leaves out some terminals that
       the block would find once the strong one has ended (two of twelve in
       ``top_random_4``, whose missing terminal ended near-far at its second
       word and was found again too late). The sure level is the study's
       average over timing fractions, and half of the random terminals lie
       half a half-chip off the grid, the worst fraction, where the search
       statistic is lower.
   * - Top-level configurations outside ``make test``
     - N_W 2048 and 4096 at 1.28 Mcps and R 16 at the full CAPACITY of 332
       run only in ``top_slow_long`` (8.6 million cycles, about 32 minutes),
       which ``make test`` leaves out to keep CI near its time.
   * - False-alarm test range
     - ``top_false_alarm`` accepts a count of one run within the range that
       holds 99.9 % of the model's noise-only runs, about ±40 % at XI_CPRE
       0x44, because each carrier's noise estimate settles within the run. A
       smaller error in the rate would pass.
   * - Gate-level reset with idle inputs
     - ``make gate`` holds every input at 0 during and after reset. A reset
       with unknown or active inputs has not been run at gate level.
   * - Area left on the table
     - Not cut: the dispatcher of nd_verify keeps about 4,900 flops of
       per-context position state beside the context RAM, and the 112
       counters of nd_regs (about 56 % of the unit) are flops rather than a
       register file. The controller keeps its latest Cpre statistics twice
       (as read and scaled by SIDELOBE, 2,048 flops each), because forming the
       scaled value at the convergence check would take 64 multipliers.
       The near-far rules added a Cpre level and a near-far value per context
       (4,096 flops), 128 parallel level compares and 64 distance tests at each
       word end, and a per-carrier maximum, so nd_controller grew from 137,062 to
       182,807 cells (19,753 to 25,571 um2, ``scripts/orfs.sh synth
       nd_controller``), and nd_peak from 78,872 to 92,445 cells. The comparison
       before a PTI or MDP ending shares the level compares and takes the value
       of the word one stage ahead through 64 selectors, which brought
       nd_controller to 185,969 cells (25,826 um2). Streaming the
       near-far compares over the neighbours would cut most of the controller's
       share but lengthen each word end.
   * - Module size
     - nd_vdispatch.sv (782 lines) and nd_ingress.sv (719) are past 600 lines in
       total, but each holds fewer than 600 lines of logic.
