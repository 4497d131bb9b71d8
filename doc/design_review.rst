Design review
=============

The plan was reviewed twice before and during the design. Each reviewer had
only the requirements and the plan, worked concrete cases through it, and
reported faults that could be shown with a failing case. The table keeps each
case, its severity, the fix now in the design (or the reason for none) and the
test or run that covers it. A test is named by its make target
(``make run-<test>``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With R = 4 and N_MD = 0 the CUW word's Cpre statistic is noise because
       of the cover, so a missed CUW rejected the context and MDP could never
       be reached.
     - High
     - Verification word R tests only the CUW: PTI if it passes, MDP
       otherwise. MD counts Cpre misses on words 1 to R-1.
     - controller_mdp, controller_nmd0, controller_cuw_md, model_block_mdp,
       top_nmd0
   * - 2
     - Censoring at ξ_Cpre drove the noise estimate to zero from reset (and
       from a correct start at ξ_Cpre of 1.5 or less), so the thresholds
       fell to zero.
     - High
     - A separate exclusion factor of at least 3, an uncensored first word
       after a restart, and a non-zero floor.
     - peak_noise_xi10, peak_noise_xi15
   * - 3
     - An MDP ending took its timing and levels from the CUW word, whose Cpre
       values are noise.
     - Medium
     - The context accumulates early, on-time and late magnitudes and the
       on-time differential product over the words whose Cpre passed (and
       the CUW word on PTI).
     - controller_mdp, back_est_cordic, model_block_mdp, top_quarter_mdp
   * - 4
     - Back-to-back beats of one carrier lost a chip in a read-modify-write of
       a shared ring word, and the ingress alone saturated the memory port.
     - High
     - The open ring word of every carrier is kept in flops and written whole
       on each completed chip, with no read.
     - front_ingress, front_chain
   * - 5
     - A 48-lane pass at M = 256 followed by a 32-lane pass at M = 128
       offered two lanes to the FHT in one cycle.
     - High
     - The sequencer holds a pass whose lane count differs until its first
       lane cannot collide, admission charges the gap, and an assertion
       checks the FHT input.
     - search_mixed
   * - 6
     - A frame tick off the slot boundary moved a live preamble's slot-relative
       hypothesis, so ownership missed it and the preamble was reported
       twice.
     - High
     - Ownership compares absolute half-chip positions modulo 2·N_W.
     - peak_owned, model_block_tick, top_frame_tick
   * - 7
     - A slow carrier's long job started just before fifteen fast jobs became
       ready, and the last fast job missed its deadline every slot.
     - Medium
     - Jobs can be set aside between passes by one more urgent job, and
       admission charges the blocking.
     - search_review, back_regs_admission_model
   * - 8
     - Round-robin dispatch let a context with a 0.8-word backlog catch up at
       1.38 times real time, so late detections reported hundreds of
       microseconds after the CUW.
     - High
     - Caught-up contexts are served first in round-robin order, and contexts
       with a backlog take the remaining lanes, oldest block first.
     - verify_backlog, verify_lastword, top_late_find
   * - 9
     - At M = 128 the FHT cannot take 48 lanes, and 32 lanes in six passes
       need 116% of the search cycles for 16 carriers at 5.12 Mcps.
     - Medium
     - No hardware change. The envelope is stated at M = 256, and admission
       refuses a configuration that does not fit. By the admission formula 13
       such carriers fit (94.5% of the cycles) and 14 are refused.
     - back_regs_admission_limit, model_admission
   * - 10
     - 64 endings in one window took 1,024 estimator cycles and 16 AXI round
       trips.
     - Medium
     - The estimator takes one ending every 8 cycles and the DMA keeps up to
       16 bursts outstanding.
     - back_est_throughput, back_dma_burst, top_burst64
   * - 11
     - A complex multiply, a 48-input comparison tree and the noise
       estimator's compare, add and accumulate were each planned in one
       stage of the 2.35 ns period.
     - Medium
     - One multiply, or one add or compare wider than 16 bits, per stage.
       Complex multiplies take two stages and their accumulate a third, and
       comparisons are streamed.
     - make synth of the whole block (no negative slack at WC) and the unit
       layouts of implementation.rst

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A carrier enabled before its feed carries noise took its first
       estimate from near-zero samples. Once noise arrived, censoring kept
       the estimate far too low for hundreds of words and noise passed both
       thresholds.
     - High
     - When more than half of a word's statistics are excluded, the estimate
       restarts from the word's uncensored mean and the word releases no
       candidates.
     - peak_level_rise, peak_exclusion_edge
   * - 2
     - A context ended by a duplicate decision, timeout or reconfiguration
       could be reused while a lane still held its block, and the old sums
       reached the new context.
     - High
     - A context number is freed only after the engine retires it and, for
       PTI and MDP, after the estimator takes its ending. Lane results of an
       ended context are discarded.
     - controller_kill_dup, controller_kill_timeout, controller_kill_reconfig,
       verify_kill, verify_reuse
   * - 3
     - One error response among sixteen outstanding writes either exposed a
       stale report or overwrote good ones that software had not seen.
     - High
     - A report stays in the block until its OKAY. After an error the DMA
       collects the outstanding responses and, when software clears the
       error, reissues in order from the failed slot.
     - back_dma_error, top_axi_error
   * - 4
     - A false CUW crossing in an early word ended the context in PTI, its
       tombstone expired before the preamble did, and a new context reported
       the same preamble again.
     - Medium
     - A tombstone that suppresses a candidate is renewed, up to R+1 word
       periods after the context was created.
     - controller_tomb_renew
   * - 5
     - With all contexts started late, six correlations a chip on one
       accumulator could not finish the CUW words in time, and reports were
       over 100 µs late.
     - High
     - Each lane has two accumulators, so the word and CUW codes are
       correlated in the same cycle, and a block was sized at 72 lane cycles
       (measured costs in the algorithm specification, "Verification worst
       case").
     - verify_full64, verify_lastword, top_late_find (worst report latency
       1.39 µs)
   * - 6
     - Admission charged one pass of blocking, but with state for only two
       jobs a whole job of an intermediate carrier can block a fast one.
     - Medium
     - Admission charges, for each carrier, the longest complete job that the
       two-job limit can put ahead of it plus the longest pass, counting only
       carriers with longer word periods.
     - back_regs_admission_model, model_admission

Review of the displacement and tombstone changes
------------------------------------------------

The later changes (CORDIC normalization, free-first tombstone placement,
renewals applied at release, displacement of a context when all 64 are live,
and the registered interrupt count and fetch pick) were reviewed in the same
way, from the requirements and the changed specification only. The first
displacement rule displaced the live context of the lowest level when that
level was below half the candidate's statistic. Rows 1 and 2 led to the rule
in the specification now.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Levels were compared across carriers whose statistics scale with M
       and whose thresholds differ, so a noise candidate on a carrier at
       M 512 displaced a confirmed preamble on a carrier at M 128, which was
       then never reported.
     - High
     - Only a context that has completed a word with PW = 1 and MD >= 1 is
       displaceable, the lowest-numbered first, with no level comparison.
     - controller_displace, controller_displace_guard, model_displace,
       top_burst64
   * - 2
     - A preamble whose last Cpre word missed had a noise-level level and was
       displaced during its CUW word. It could not be found again, so a
       report that the old rules always gave was lost.
     - High
     - A context that has passed a word, or is in its first word, is never
       displaced.
     - controller_displace_guard, model_no_displace
   * - 3
     - Two candidates could wait for the same ended context and both be
       granted its number.
     - Medium
     - Candidates are allocated one at a time, and a context claimed by a
       waiting candidate is taken for the next one.
     - controller_displace_wait
   * - 4
     - A word end and a displacement of the same context in one cycle had no
       stated order, so a PTI could be lost or a context end twice.
     - Medium
     - A displacement waits until no word end is in flight, so the word-end
       rules take effect first. The assertion that a displaced context was
       displaceable with no word end in flight is in the ownership proof.
     - controller_displace_race, make formal (own_bmc, own_prove)
   * - 5
     - Displacement churn under noise at a low XI_CPRE adds backlog that the
       verification budget was not recomputed for.
     - Medium
     - None yet. Only contexts that missed a word are displaced, which limits
       the churn, but no run has measured it. Listed in known_issues.rst.
     - None
   * - 6
     - A renewal deferred to the release could land on a tombstone placed
       anew in the same entry.
     - Low
     - Renews and scans of an entry placed anew are dropped, and a pending
       mark is dropped when its entry goes invalid or a new tombstone is
       placed in it (the controller's placed pulse to the peak manager). A hit
       still in the ownership scan is dropped when its entry was placed anew
       after the scan read it, which for the last three hypotheses of a pass
       covers the gap between passes.
     - controller_tomb_free, peak_renew_burst, peak_renew_replace,
       peak_renew_window, model_renewal, top_renew_evict_long
   * - 7
     - A candidate waiting for an ended context survived its carrier's
       restart and took the context with the old slot and position.
     - Low
     - A candidate whose carrier restarts before its context is created is
       dropped and counted.
     - controller_displace_restart
   * - 8
     - A RING_SIZE write with wrapped ring pointers could leave the unread
       count behind the COUNT interrupt stale for a cycle.
     - Low
     - The registers pass RING_SIZE and the other DMA fields to the DMA a
       cycle before PREADY, and the count is formed from the next pointers.
     - back_dma_coalesce (COUNT across a ring wrap), top_ring_resize
   * - 9
     - With both parts of the frequency sum zero the CORDIC reads 18,182, and
       a sum saturated in one part biases the angle.
     - Low
     - The context keeps the on-time sum in 36 bits, which words 1 to R
       cannot overflow, and the estimator normalizes it by a left or right
       shift. A zero sum reports frequency 0.
     - back_est_wide_sum (R 16, M 512, N_W 4096, full scale), back_est_cordic
       (zero sums), controller_dp_full

Review of chip-matched correlation and the verification threshold
------------------------------------------------------------------

The change to correlate each chip with the mean of its two samples, and to
give controller rule 4 a threshold of its own (XI_VER), was reviewed in the
same way, from the requirements, the plan of the change and the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A context at an even h = 100 with a block at n0 = 0. The old readiness
       rule let the block start one chip early, but the late pair of its
       last chip takes the first sample of a chip that is not yet written.
       The lane read zero, or the previous lap where that chip opens a ring
       word, and the result depended on dispatch timing.
     - High
     - A block is ready when its last needed chip,
       ``n0 + 16 + floor(h/2)``, is below the write position. An assertion
       checks every fetch against the write position.
     - verify_chipmatch, verify_small_chipmatch (h = 0, 1, 32, 33, 100 and
       191 at 1.28 Mcps with idle lanes), assertion ``a_read_written``
   * - 2
     - Pair values taken from consecutive taps of the delay line gave lane
       j samples 3j chips away from its Gold chip under the four-cycle lane
       stagger, so lanes 1 to 47 lost the signal.
     - Medium
     - Lane j pairs its own taps at delays 7j and 7j+1. The line was already
       long enough, and each pass pushes one more chip.
     - search_lanes_all (a terminal at every lane position, 48 lanes at
       M = 256 and 32 at M = 128, bit for bit with the model)
   * - 3
     - A verification threshold low enough that a false context passes a
       word with probability 0.1 keeps the false contexts near 18, but
       about 7e-4 false MDP reports a word and carrier reach word R, and
       at 0.2 it is 8.5e-3.
     - Medium
     - The operating point is chosen under a limit of 1e-3 false reports
       per word period and carrier as well as the context budget.
     - ``make mc`` (Pfa with its confidence bound at the operating point of
       algorithm.rst), top_false_alarm
   * - 4
     - The plan stated 12 carriers at 5.12 Mcps with M = 128, where the
       admission formula admits 13 (94.5 %).
     - Low
     - One figure, 13 admitted and the 14th refused, from the pass cost
       N_W + 25, in the test and the test plan.
     - back_regs_admission_limit

Review of the strong-preamble change
------------------------------------

The near-far rules (NEARFAR, the search threshold from Tprev and the live Cpre
levels, the near-far check and the CUW rule) had one reviewer with the
requirements, the plan and the specification. The reviewer recomputed the
sidelobe profile from the specification's codes in floating point and worked
cases through the rules. Its level figures rest on the reviewer's scale of the
statistic and were not simulated.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - N_W 4096, M 256, 1.28 Mcps and NEARFAR 51 (twice the 0.62 % sidelobe
       at zero offset), with a terminal near 0 dB at +3 kHz, past
       ±1/(2·M·Tc). The peak falls to 0.26 of its value and the sidelobes do
       not. The largest reaches 1.52 % of the peak, and two or three cells
       of each signature above 1.25 % pass Th_ver every word and end in MDP.
       At 1.28 Mcps with M 512 the ratio reaches 13 %.
     - Medium
     - The recommended NEARFAR of every N_W, M and chip rate comes from the
       profile at offsets up to ±3 kHz. The field is 12 bits, and a
       combination beyond it is stated as unprotected.
     - ``make mc-strong`` at 1.28, 2.56 and 5.12 Mcps with offsets up to
       ±3 kHz, and the table of recommended values in doc/algorithm.rst
   * - 2
     - A terminal near 0 dB that starts at half-chip 192, one past the
       window. Hypothesis 191 sees a quarter of its peak, so Tjob is a
       quarter of the peak and three sidelobes pass every job. The near-far
       check rejects them after a word with no tombstone, so they come back
       every word. A dropped job (Tprev 0) or a frame tick that moves the
       peak out of the window does the same.
     - Medium
     - The search reference is the larger of Tprev and the largest Cpre
       level of the carrier's live contexts. A strong terminal entirely
       outside the window is stated as a limit.
     - top_nearfar_edge, top_nearfar_drop, peak_near_live, peak_near_drop, model_search_ref,
       ``make mc-strong`` with delays of 96 to 110 chips
   * - 3
     - R 8, N_MD 3, NEARFAR 51. Terminal A at -6 dB and terminal B at -20 dB
       on one carrier. B misses word 3 and rule 5 keeps it with MD = 1, but
       a near-far check on its latest Cpre statistic would reject it, so the
       N_MD tolerance would be lost on every carrier that holds a strong
       terminal.
     - Low
     - The near-far check compares each context's Cpre level, the last
       passing Cpre statistic (starting from the search statistic), which a
       missed word leaves unchanged.
     - controller_nearfar_miss, model_nearfar_rules, top_nearfar_weak
   * - 4
     - NEARFAR was planned as one global field written live, like SIDELOBE.
       One value cannot serve a 2048/128 carrier (about 114) and a 4096/256
       carrier (51) at once.
     - Low
     - NEARFAR is a per-carrier CFG3 field, shadowed and committed like
       XI_VER, so a write never meets live contexts.
     - back_regs_nearfar, top_nearfar_carriers

Review of the running reject
----------------------------

For controller rule 2 (the running reject at word R), the requirements, the
change to the specification and the whole of the algorithm and interface
specifications were read. Cases were worked through the codes, the
statistics, the peak rules, the search threshold and the controller rules at
the operating point, at R 4 with N_MD 3 and at R 16 with N_MD 15. The miss
rate was taken from ``model_mc_quick`` (150 trials at each of -22, -21 and
-20 dB) and from the same run on two copies of the model that are not kept,
one without rule 2 and one that prints every word end of the operating
point.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Operating point. A preamble at -21 dB is found in its first word,
       passes words 1 to 7, and its CUW statistic at word 8 stays below
       Th_CUW. Before the change the context ended in MDP with a slot inside
       the preamble, which is a detection. The Cpre statistic of the CUW word
       is noise, and it passed Th_ver in 35 of 453 CUW words of the run (one
       statistic exceeds 2.5 times the estimate with probability 1.95e-2, and
       the Cpre statistic is the largest of three). The context then ends
       running, and no later search can find the preamble, because only its
       unique word is left. The same holds for a preamble found in words 2 to
       N_MD + 1, whose word R follows a missed CUW, and at N_MD >= R - 1 for
       one found in any word. The added miss rate is the CUW miss rate times
       about 0.077. At -21 dB 31 of 151 CUWs missed, which gives about
       1.6e-2 against the 5e-4 of ``make mc``. For the miss rate below 1e-4
       at -19.5 dB (``make mc-deep``) to hold, at most about 1 CUW in 800
       may miss there. This partly reopens case 1 of the first review, since
       a noise Cpre statistic at word R again decides between a report and a
       reject.
     - High
     - Rule 2 compares the Cpre statistic of word R with Th_Cpre instead of
       Th_ver. The rest of the preamble is found only if the search of the
       same word passes it at Th_search, which is at least Th_Cpre, so the
       rule keeps its purpose, and noise passes Th_Cpre with a probability
       below 1e-4.
     - ``model_running_rule`` (a last word between Th_ver and Th_Cpre ends in
       MDP), ``controller_running`` and ``make mc`` at the operating point
       (doc/algorithm.rst, "Operating point"). With the fix ``make
       mc-deep`` gives 1 miss at -20 dB and none at -19.5 dB in 30,000
       trials each, as before the rule.
   * - 2
     - Two terminals A and B of one signature at one cell (within 2
       half-chips), B starting 3 words after A and at least as strong. At
       A's word R the Cpre statistic (B's word 6) exceeds A's CUW statistic,
       so rule 1 fails and rule 2 ends A running. B is found in the same word
       period and reported, and A is never reported. Before the change A
       ended in MDP and was reported, its tombstone expired two word periods
       later, and B was found in its word 8 and reported too. The
       requirements list two terminals of one signature less than a segment
       apart as a corner case.
     - Low
     - None. The fix of case 1 does not help, because B passes Th_Cpre.
       With B starting 1 or 2 words after A, one of the two was lost before
       the change as well.
     - ``top_running_pair``, which fails (doc/known_issues.rst)
   * - 3
     - A running reject at word R and the ownership check of a candidate at
       the same position, from the search job of the same slot, in one cycle.
       doc/interface.rst gives the outcome as suppression by the live context
       or by its tombstone, but a running reject places no tombstone. If the
       check comes after the ending, the candidate takes a context, which is
       what rule 2 relies on. If it comes before, a preamble that started in
       the slot after the context's search slot is lost, because only its
       unique word is left. The specification does not state the order. By
       its timing the word end comes first. The last block of word R at h
       needs chip ``B_R + N_W + floor(h/2)`` and the search job of the same
       slot needs chip ``B_R + N_W + 95``. Hypothesis h leaves the search at
       least one pass (N_W + 25 cycles) after the job starts, and three
       passes for h of 144 or more, while a block of a context that is not
       behind is dispatched within 960 cycles at the envelope.
     - Low
     - The controller rules state that a running reject reaches the
       controller before the search of the same word period checks a
       candidate at its cell, with the timing above, and the row of
       doc/interface.rst gives that outcome.
     - ``top_late_start`` (h 69 and 121 at M 128, in the third and fourth
       passes). No test runs a cell near h 191.

The other cases worked showed no fault. A preamble that starts at the
context's cell in the slot after the context's search slot fills the
context's words 1 to R. The context ends running, the search of the same word
period is owned by nothing and finds the preamble's word R, and the new
context ends in PTI on the CUW at its word 1 with a slot inside the
preamble. The job's Th_search comes from Tprev or Lmax, both near the
preamble's own statistic and scaled by NEARFAR/4096, so it does not hold the
candidate back. That search is the preamble's last chance, and before the
change the preamble was always lost and a false MDP reported. A preamble that
starts later leaves the search more words.
At the operating point a preamble found in word R - 1 or R whose CUW misses
is rejected as missed, as before. With R 4 and N_MD 3, or R 16 and N_MD 15,
every false context still reaches word R, and rule 2 turns about 8 % of
their false MDP reports into rejects. A sidelobe context of a strong terminal
ends near-far before word R at the recommended NEARFAR, and at NEARFAR 0 it
ends running instead of in MDP while the terminal lasts. A reconfiguration,
a disable or the timeout that meets word R ends the context once as a
reject, and the timeout expires about one word period after word R. A context
that ends running is no longer live, so it takes no part in the convergence
or near-far check of that word end. In every case worked each context ended
once within R+1 word periods, and no preamble was reported twice.

Review of the dual-polarization change
--------------------------------------

The plan for paired carriers was read against the requirements and the
specification before the specification of pairs was written. The reviewer
recomputed the SRAM, the search cycles of eight pairs, the ring margin with
pass pairs and the DPDI sum widths, and found them sound. The fixes are in
doc/interface.rst ("Paired carriers") and doc/algorithm.rst ("Paired
carriers"). Each case is covered by the reference model's cases and by unit
and top-level tests of the RTL, named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A caught-up paired context has two ready blocks every 16 chips, one a
       branch, so it fell into the oldest-first class. With 24 caught-up
       pairs and 8 new paired contexts 0.8 word late (N_W 4096, 5.12 Mcps)
       the new ones held all 8 lanes for about 24,600 cycles, and every
       caught-up pair reported about 58 us late. At N_W 1024 the stall
       exceeded the lead of the running-reject argument.
     - High
     - Readiness is counted a branch, and the lane that finishes one
       branch's block takes the other branch's block of the same period
       next. The wait bound of a caught-up block and the running-reject
       lead are restated for pairs.
     - ``verify_pair_lastword`` (N_W 4096, longest waits 150 and 215
       cycles against 1,262 and 1,411), ``verify_pair_lag1024`` (N_W 1024,
       156 and 226 cycles), ``top_pair_running_reject``
   * - 2
     - A restart that did not fall at a primary beat (a commit of a disabled
       carrier, CTRL.ENABLE, a gateway code write) let the secondary start a
       sample early or late, with the beats still alternating, so nothing
       flagged it. The combined peak lost about 2 dB.
     - High
     - Every restart of a pair takes effect just after a primary beat for
       the primary and after the secondary's next beat for the secondary.
       The ingress also checks equal sample counts after every secondary
       beat.
     - ``model_pair_restart_align``, ``model_pair_sample_order``,
       ``front_pair_ingress`` (every cause at each cycle of a beat),
       ``back_regs_pair``, ``top_pair_sweep``, and
       ``top_pair_sweep_boundary``, ``top_pair_sweep_commit``,
       ``top_pair_sweep_enable`` and ``top_pair_sweep_code`` (each cause at
       each of the 41 cycles of a 5.12 Mcps beat)
   * - 3
     - A disabling commit of carrier 3 was pending when carrier 2 was
       paired. The pair formed, then the pending commit disabled carrier 3
       alone, and every paired context timed out with no error.
     - Medium
     - A pairing commit of the primary is refused (ERROR.CONFIG) while the
       secondary has a commit pending, and every commit of the secondary is
       refused while the pair is in force or pending.
     - ``model_pair_commit_refusal`` and ``back_regs_pair``, with both
       orders of the two slot boundaries, and ``top_pair_pending``
   * - 4
     - Eight pairs reached weight 64 with only 32 rows live, and displacement
       acted only when all 64 rows were live, so a real candidate was dropped
       beside displaceable false contexts. Without a weight rule for single
       candidates the weight could reach 80.
     - Medium
     - Every candidate is allocated by weight, displacing displaceable
       contexts lowest-numbered first until it fits, and nothing is
       displaced when that cannot make room. The live weight never exceeds
       64.
     - ``model_weight_alloc`` and ``model_weight_displace`` (weight 64 with
       displaceable single and paired contexts, offered single and paired
       candidates, also through the block model),
       ``controller_weight_displace``, and ``weight_bmc`` and
       ``weight_prove`` of ``make formal``
   * - 5
     - A pair job can release 8 paired candidates, weight 16. The plan's
       estimate for 8 paired contexts first found in their last Cpre word
       beside 24 busy ones was about 140 us after the unique word, against
       the 10 us it claimed.
     - Medium
     - The late-find limit of pairs is estimated in doc/algorithm.rst from
       the measured block cost, and measured at unit level, where the late
       contexts catch up 45,357 cycles after their creation, 22,637 cycles
       before the last chip of the unique word.
     - ``verify_pair_lastword``, ``top_pair_late_find`` (worst report
       latency 724 cycles, 1.70 us, at 6596e66)
