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
     - make synth and the unit runs of implementation.rst; the
       whole-block timing is still open (known_issues.rst)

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
       correlated in the same cycle, and a block costs at most 72 lane
       cycles.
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
       No test writes RING_SIZE with wrapped pointers (known_issues.rst).
     - back_dma_coalesce (COUNT across a ring wrap), not this case
   * - 9
     - With both parts of the frequency sum zero the CORDIC reads 18,182, and
       a sum saturated in one part biases the angle.
     - Low
     - None. Model and RTL follow the same rule. Listed in known_issues.rst.
     - None
