Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and weaknesses of the block on main, which is release 1.0 (commit f2c030d)
with paired carriers added. The items of paired carriers do not apply to the
release. A failing test of ``make test`` named here is also listed in
dv/known_failures.txt, so that ``make test`` reports it without failing. Where
an item gives no commit, the commit of its figure was not recorded.

Failing tests and waived mutants
--------------------------------

.. list-table::
   :widths: 30 70

   * - ``top_running_pair``
     - Two terminals of one signature at one cell, the second starting 2 to 4
       words after the first and 3 dB stronger, give one report on each of
       three carriers where the test expects two, in the block and the model
       alike (``make run-top_running_pair``, f28e391 in ``make ci``). The
       cause is the running reject below.
   * - ``top_random_pair_1``
     - The random scenario of seed 101 draws a single carrier of N_W 2048 and
       M 128 beside strong terminals, and gets one false report near a placed
       preamble there, in the block and the model alike (``make
       run-top_random_pair_1``, d116367 in ``make test``). It is the near-far
       weakness of 2048/128 below, not a fault of the pair on carriers 12 and
       13, whose reports match the model.
   * - ``controller_restart_cand``
     - Of 96 points, one fails. A candidate owned by a live context of its
       carrier, whose carrier restarts in the cycle the controller accepts
       it, is dropped without a count, where a restart one to three cycles
       earlier counts it in DROPPED_CANDS (``make
       run-controller_restart_cand``). No context is made in either case.
       The owned path of nd_ctrl_alloc sets neither its commit nor its drop
       flag, and the restart in the accepting cycle counts only a candidate
       that was to commit. doc/interface.rst does not say whether a candidate
       dropped by its carrier's restart counts in DROPPED_CANDS.
   * - Mutants m23 and m29
     - Waived in dv/mutants/mutants.tsv. m23 changes the reset value of a peak
       job's quiet flag, which every job start clears before it is read. m29
       runs a loop of nd_ingress one pass past the last carrier, which touches
       nothing used, and eqy could not partition nd_ingress to prove it.

Features not yet built
----------------------

.. list-table::
   :widths: 30 70

   * - Later hardware
     - Frequency-bin search, channel-estimate handoff, clock gating of idle
       lanes and strong-preamble cancellation are neither specified nor built.

Missed targets and checks not yet met
-------------------------------------

.. list-table::
   :widths: 30 70

   * - Verification lane cycles per block
     - A block costs 59.6 lane cycles on average and at most 77 with 64
       contexts, 104 with ring writes every other cycle and 149 where 20
       segment ends meet, against 72 (``make run-verify_full64``,
       ``run-verify_modes``, ``run-verify_rr_together``, f28e391 in ``make
       ci``), because blocks whose segments end together queue for the one
       segment-end stage. The ring margin stays positive at CAPACITY 332 and
       no block is dropped (``make run-verify_worst_lag``).
   * - Time of ``make ci``
     - 2,012 s in ``.ci/run`` on a clean clone of 44a42b5 with eight jobs on
       8 cores, against the half hour (1,800 s) aimed at. The restart sweeps
       of the unit and top-level benches add about 1,300 CPU-s, and the
       run's first minutes shared the machine with a gate-level build.
   * - False reports near three strong terminals on 2048/128
     - 1.1e-3 false reports a word period (99 % upper limit 2.0e-3) against
       1e-3, with three terminals at -6 to 0 dB and R 8 (``make
       mc-strong-multi-long``), because noise lifts cells of their sidelobes
       past the near-far rules. NEARFAR 220 meets the limit but raises the
       miss rate of a -12 dB terminal near them to 0.20 to 0.25.
   * - False reports at R 5 with N_MD 3
     - 1.1e-2 false reports a word period on noise alone on N_W 2048, M 128
       (``make mc-same-sig-context``), because an MDP ending needs one passed
       word among words 1 to 4. The recommended N_MD 1 meets 1e-3, but the
       random top-level tests still configure such carriers.
   * - False reports on N_W 4096 with M 512
     - At the operating point's thresholds, sized for L 16, L 8 gives up to
       5.9e-3 false reports a word period near a strong terminal (``make
       mc-strong-4096-512``). Its own L 8 thresholds give one report at -6 dB
       at 1.28 Mcps (99 % upper limit 1.4e-3) and raise the miss rate at -21
       dB to 3.3e-3, 0.15 and 4.8e-2 at 5.12, 2.56 and 1.28 Mcps (``make
       mc-strong-4096-512-l8``).
   * - Strong terminal at the window edge
     - A terminal at -1 and 0 dB at or past the window edge (96 to 110 chips)
       gives 0.11 and 0.22 false reports a word period (``make
       mc-strong-edge``), because its context at h 191 holds a quarter of its
       peak or less, too little to suppress its sidelobes.
   * - top_single on the whole-block netlist
     - Not run. It converts and compiles on the netlist of 6d304a0 but
       reached cycle 4,068 of 736,882 in 293 s (``make gate-top``), so it
       needs about 15 hours. The release does not wait for it.
   * - Gate-level coverage
     - Only nd_controller, nd_scheduler and nd_sample_mem ran alone in
       top_single, the other unit netlists in groups (``make gate-top-mixed``,
       64299b3 and 23dd2a0), and no other top-level test ran on a netlist.
       ``make gate-front`` ran only before the read register of nd_sample_mem
       (e66ff06), ``make gate-back`` cannot check the CORDIC input, and
       ``make gate`` holds every input at 0. dv/gate/icarus_flops.py is
       checked only by three runs.
   * - Timing between units
     - The whole block is not laid out, so the ports between units are timed
       only through the port delays of syn/constraints.sdc, and the
       nd_smem_arb glue only by ``make synth`` (no negative slack at 20c20f5).
   * - Gate level of paired carriers
     - nd_report_dma, nd_regs, nd_scheduler, nd_estimator and nd_ingress are
       reset from unknown state at gate level on the RTL of main (23dd2a0,
       72f5329 and 20c20f5). nd_search, nd_fht_dpdi, nd_noise, nd_peak,
       nd_verify and nd_controller have changed since the release and have
       not been run at gate level on main.
   * - Truth check of ``top_pair_late_find``
     - The test, run alone (``make run-top_pair_late_find``, 6596e66), gets
       32 reports from the block, as the model predicts, with a worst latency
       of 724 cycles. Its truth check does not match the reports of the 8
       late paired terminals of carriers 14 and 15 to the terminals it
       placed, and counts them as 8 false reports on noise alone, so the
       test fails. The placement of those terminals in the bench, and so
       whether they are found in their last Cpre word as intended, is not
       yet confirmed.
   * - Offsets of the long restart sweeps
     - Run alone at 6596e66, ``top_pair_sweep_boundary`` passes, and
       ``top_pair_sweep_commit``, ``top_pair_sweep_enable`` and
       ``top_pair_sweep_code`` fail only their own count of placed offsets:
       the bench placed 28, 40 and 40 of the 41 offsets of the beat, and
       each placed offset matched the model. The short ``top_pair_sweep``
       of ``make test`` places every offset of an 8-cycle beat for all four
       causes.
   * - Latest lag of a paired context
     - ``verify_pair_lag1024`` creates its late paired contexts 1,128 chips
       after the first chip of word 1, 30 chips short of the latest lag of
       a pair at N_W 1024 and 5.12 Mcps (1,158 chips), so the least ring
       margin of the specification (843 chips) is not measured.

Weaknesses
----------

.. list-table::
   :widths: 30 70

   * - Chip count wrap at the top level
     - The chip count of a carrier wraps modulo 2^32, about every 14 minutes
       at 5.12 Mcps. Only the verification unit tests run across the wrap
       (``make run-verify_full64_wrap`` and three more), because a top-level
       test would need 2^32 chips. No test fetches a word that has really
       been overwritten across the wrap, and the search scheduler and the
       controller are checked across it only by reading their compares.
   * - Pin check with free contexts
     - Free context slots of the verification bench hold random chip
       positions, which can hide a fault of the verification pin in a test
       with fewer than 64 live contexts. Mutant m34 survived
       ``verify_pair_lag1024`` for this reason and is caught by
       ``verify_lastword``, which fills all 64.
   * - Ring writes against a burst of W beats alone
     - The top-level ring tests (``make run-top_ring_resize_flight`` and
       ``run-top_ring_move_flight``) always take AW at once, so no test
       writes a ring register while a burst has presented W beats and no AW.
       The unit test ``back_regs_ring_lock`` drives the lock directly.
   * - Model of a pair whose secondary stops
     - The model completes a pair's search job a pass time after it is ready,
       counted on the secondary's chips, so it never completes a job whose
       secondary stops within that time after the job is ready. It keeps a
       job that never becomes ready pending, with no deadline drop and no
       OVERFLOWS. ``top_pair_second_stop`` stops the secondary 800 chips
       after the job's window and checks DROPPED_HYPS and OVERFLOWS against
       the specification, not the model. The specification does not give the
       chip of the deadline drop, nor whether clearing CTRL.ENABLE counts the
       pending jobs.
   * - Deadline lead of a pair job
     - A pair's job starts no pass pair later than ``2 * N_W + 306`` cycles
       before its deadline, and the admission check does not charge this
       lead. At the reset CAPACITY of 332 the 5 % of a word period that the
       check leaves free covers it, but at a lower CAPACITY nothing shows
       that an admitted configuration with pairs loses no pass pair to it.

   * - Running reject and a second terminal at one cell
     - Controller rule 2 ends a context as a running reject when its word R
       passes Th_Cpre without the CUW rule, so a second terminal of the same
       signature at the same cell, starting about three words later and at
       least as strong, ends the first one's context. A ratio form of rule 1
       reports both (``make mc-running-pair``) but is not built, because it
       reports a -21 dB terminal twice in 600 trials of ``make
       mc-strong-4096-512 CUW_SHIFT=2``.
   * - False reports near one strong terminal
     - At -6 dB, ``make mc-strong-long`` gives 3 false reports in 2,400 trials
       (below 5.1e-4 a word period at 99 %, within 1e-3). They are the
       terminal's own signature 2.7 half-chips away, which neither convergence
       nor a tombstone ends, and sidelobes at 0.04 to 0.06 of its level on
       2048/128, above the NEARFAR scale.
   * - Several strong terminals on one carrier
     - Over the estimator's offset range the sidelobe ratio grows to 1.21 % on
       4096/256 and 2.68 % on 2048/128, so the recommended NEARFAR keeps a
       margin of 1.44, 1.16 and 1.07 (on 1024/256) instead of 2 (``make
       mc-sidelobes-range``). Up to 3 of 4,800 strong terminals are missed
       (``make mc-strong-multi-long``), most near a stronger terminal of
       another signature, and one is reported 2.4 half-chips away by a context
       created before it started, which counts as a false report. ``make run-top_random_1 TOP_SEED=12`` and ``make
       run-top_random_2 TOP_SEED=13`` each give one false report in the block
       and the model alike. ``make mc-same-sig-case`` replays the second.
   * - Random seeds outside ``make test``
     - Of the runs of the random top-level tests at TOP_SEED 20 to 27,
       random_2 at 25 and 27 and random_3 at 24 and 26 fail on false reports
       near strong terminals, in the block and the model alike. random_3 at
       24 is on an L 2 carrier, which the near-far study does not cover.
   * - Displacement under churn
     - ``make run-top_churn`` gave 693 displacements and 97 dropped
       candidates, equal to the model, with no dropped hypothesis, overflow or
       dropped report, but the verification budget has not been recomputed
       for contexts created by displacement.
   * - Noise field and queued search jobs
     - At the least admitted CAPACITY a search job can wait about 17,000
       cycles, and a report that ends in that wait holds the earlier noise
       estimate. The model flags a noise race only within 4,000 cycles, so
       the report-path tests set the wait (``set_search_latency``).
   * - Disable committed to a stopped carrier
     - A commit (a disable too) to a carrier whose samples have stopped stays
       pending until its next slot boundary, and every later CFG0 to CFG3
       write to it is refused with PSLVERR. Clearing CTRL.ENABLE or resuming
       its samples releases it.
   * - Tombstone expiry scan
     - Expiry is found by a scan, up to 67 cycles after the chip count passes
       it.
   * - Renewal beside an ending at a restart
     - A context whose word ends in the cycle of its carrier's restart places
       no tombstone, but the controller's placement flag to the peak manager
       (``o_tomb_placed``) still names the entry that the tombstone would
       have taken, because gating it would put the restart input on a path to
       that output. When all 64 entries hold tombstones, that entry is the one
       placed earliest, and the peak manager drops the renewals that jobs in
       flight hold for it, so it can expire before its renewed expiry. No
       test covers this.
   * - Candidate release held off
     - While a candidate waits for an ended context to be freed, the
       controller holds its candidate ready low, for hundreds of cycles when
       many reports wait for the estimator. After about one word the peak
       manager cuts the release short and counts the rest as dropped.
   * - Cut of a queued release
     - A finished job that waits for its release behind another job's held
       release, and is cut by the next job of its job state, is cleared from
       the queue with its candidates neither released nor counted in
       DROPPED_CANDS (nd_peak_rank clears its pending flag at the cut). A
       probe of the nd_peak bench with 10 peaks in the cut job released none
       and counted none, where the model releases 8 and counts 2. Not mended,
       and no test of ``make test`` sends the case.
   * - Model timing of a release beside a restart
     - The model releases a job's candidates earlier than the block (about
       400 cycles earlier in the setups of ``top_restart_release_1`` to
       ``top_restart_release_5``, at the model's default search latency of
       700 chips), and flags no race for a restart that falls between the
       two. A comparison of REJECTS with the model after such a restart
       differs by the contexts of that release. The restart sweeps therefore
       print the model's counts and check the rule that a restart leaves
       REJECTS unchanged afterwards.
   * - Pins across a restart late in the chip count
     - A search job with a pass in flight at its carrier's restart keeps its
       pin at the old chip position until the pass ends. Where the old run's
       chip count was past about 2^31 (about 7 minutes at 5.12 Mcps), the
       ingress then finds every chip written before the pass ends ahead of
       the pin and counts it in OVERFLOWS, up to about 50 at N_W 4096. The
       verification pin, kept to the next round end, adds one or two. In the
       same way a verification block dispatched before the restart and
       fetched after it can be found late and counted in DROPPED_HYPS. Found
       by reading only, not mended and not tested.
   * - Reject reason not visible
     - The reason of a reject is kept inside the controller, and REJECTS
       counts every reason together, so displacements are counted only by
       the model.
   * - End of a stream in a search job
     - Where the model's search latency is a word or more, the noise that the
       harness adds at a run end (test plan, "Run end") brings in the next
       job's samples, which only the block runs, and a context it creates
       gives one REJECTS more than the model. Tests without a run end
       (``top_ring_full``, the port tests) pass only while that job releases
       no candidate.
   * - Model and races
     - The model counts its timeout in chips, does not model scheduler drops,
       and flags events within 4,000 cycles whose order is left open. On a
       flagged carrier the tests compare reports and counters loosely, within
       a range that on a busy carrier can be wider than the count.
   * - Expected terminals
     - The exactly-once check expects a report only from a terminal 7.5 dB
       above a crossing level (``make run-top_levels``) or at the sure level
       of ``make mc``, which was measured at the operating point only. In most
       directed tests no terminal meets either, so there the check finds
       double reports but not missing ones. With NEARFAR above 0 a terminal
       near a much stronger one is not expected.
   * - Top-level configurations outside ``make test``
     - N_W 2048 and 4096 at 1.28 Mcps with R 16 at CAPACITY 332 run only in
       ``top_slow_long`` (about 32 minutes).
   * - False-alarm test range
     - ``top_false_alarm`` accepts a count within the range of 99.9 % of the
       model's noise-only runs, about ±40 % at XI_CPRE 0x44, because each
       carrier's noise estimate settles within the run, so a smaller error in
       the rate would pass.
   * - Area left on the table
     - nd_verify keeps about 4,900 flops of dispatch state beside its context
       RAM, and the 112 counters of nd_regs (about 56 % of it) are flops. The
       controller keeps its latest Cpre statistics both as read and scaled,
       because scaling them at the convergence check would take 64
       multipliers. The near-far rules took nd_controller from 137,062 to
       182,807 cells (``scripts/orfs.sh synth nd_controller``).
   * - Hold margin of nd_fht_dpdi
     - Its layout on main meets hold at BC by +0.4 ps (``make pnr``,
       37e67fa), so a small change to the unit or the flow can turn it
       negative.
   * - Module size
     - nd_vdispatch.sv (1,010 lines), nd_regs.sv (932), nd_ingress.sv (811)
       and nd_sched_search.sv (790) are past 600 lines. Leaving out blank
       lines, comments, declarations and assertions, nd_vdispatch.sv,
       nd_ingress.sv and nd_sched_search.sv hold about 580, 510 and 500
       lines, and nd_regs.sv about 610, so nd_regs is at the limit.
