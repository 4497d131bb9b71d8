Test plan
=========

Noddy-RACH is verified by self-checking Verilator testbenches, one shared build for each
unit area and one for the top level. Every test runs on a fixed seed with assertions enabled,
prints its progress, and exits non-zero on a mismatch, a watchdog time-out or an assertion.
Expected values come from the transaction-level C++ reference model in ``dv/model`` or from an
independent implementation written in the testbench from the specification, never from the
RTL. Coverage of the RTL and the formal proofs of the controller and of the peak ranking's
release are run as two further make targets.

Running the tests
-----------------

You run the tests from the repository root. Each test area keeps its own ``dv/<area>/tests.mk``,
which registers its tests and builds its model into ``build/<area>/``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - Result
   * - ``make test``
     - Runs every registered test and prints the number passed and failed.
   * - ``make run-<test>``
     - Runs one test, for example ``make run-controller_pti``.
   * - ``make list-tests``
     - Prints the names of the registered tests.
   * - ``make run-top_random_1 TOP_SEED=5``
     - Runs a top-level test on another seed. ``TOP_SEED`` (1 by default) seeds the bench, and
       the random scenarios ``top_random_1`` to ``top_random_4`` also draw their scenario from
       it.
   * - ``make run-top_churn``, ``make run-top_renew_evict_long``, ``make run-top_renew_scan``,
       ``make run-top_renew_scan_pass1``, ``make run-top_sidelobe_write``,
       ``make run-top_slow_long``, ``make run-top_stall_full``, ``make run-top_stop_full``,
       ``make run-top_reset_full``, ``make run-top_pair_sweep_boundary`` (also ``_commit``,
       ``_enable`` and ``_code``), ``make run-top_pair_envelope``, ``make
       run-top_pair_late_find``, ``make run-top_pair_running_reject``
     - Runs one of the top-level tests that take longer than a minute and are left out of
       ``make test`` (``TOP_ALONE_TESTS`` in ``dv/top/tests.mk``).
   * - ``make mc``
     - Runs the reference model's Monte Carlo study of fixed point against floating point.
   * - ``make coverage``
     - Rebuilds every area with coverage, runs its tests and checks the 90% target.
   * - ``make formal``
     - Runs every SymbiYosys task under ``formal/`` and accepts only PASS.

The coverage, formal and mutant targets and the schedule of ``make ci`` are defined in
``mk/checks.mk``, which the Makefile includes.

Test areas
----------

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Area
     - Testbench
     - Reference for expected values
   * - model
     - ``dv/model/nd_model_test.cpp``
     - Code tables, arithmetic and block runs of the reference model itself.
   * - front
     - ``dv/front/tb_front.sv``
     - Models in the testbench of the requantizer, the ring layout and the code generators.
   * - search
     - ``dv/search/tb_search.sv`` with a C++ driver
     - Reference model statistics per hypothesis and signature, through DPI.
   * - peak
     - ``dv/peak/tb_peak.sv``
     - Reference model noise estimate and candidate list, through DPI.
   * - verify
     - ``dv/verify/tb_verify.sv``
     - Reference model word statistics per context, through DPI.
   * - controller
     - ``dv/controller/tb_controller.sv``
     - Scripted word outcomes with the expected endings and counters of each test.
   * - back
     - ``dv/back/tb_back.sv``
     - CORDIC, interpolation, report layout and admission formula written in the testbench.
   * - top
     - ``dv/top/tb_main.cpp`` on ``nd_rach_top``
     - Reference model of the whole block driven by the C++ channel generator.

Features
--------

Each feature of the requirements is listed with the tests that exercise it. A test named here
exists in its area's ``tests.mk``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - RAM wrappers and FIFO
     - ``front_ram``, ``front_ram_macros``, ``front_fifo``
   * - Ingress, AGC, requantization, slot timing, ring buffers
     - ``front_ingress``, ``front_chain``, ``front_smem``, ``top_discards``, ``top_rates``
   * - Frame ticks, the job of the slot in progress dropped by a moved tick and counted once
     - ``top_frame_tick``, ``top_tick_moved_twice``, ``top_tick_aligned_moved``,
       ``top_tick_moved_many``, ``top_pair_tick``, ``top_pair_tick_twice``, ``search_realign``
   * - Sample memory order (write, then verification read, then search read)
     - ``front_smem`` (the grants of nd_smem_arb for all eight mixes of the three valid bits
       against a table, and against the rule in every cycle of random traffic)
   * - Ingress overflow, flagged and counted
     - ``front_ingress``
   * - Code generator and segment-start table
     - ``front_codegen``, ``front_gold``, ``model_gold``, ``model_walsh``
   * - Search correlator, 48 lanes and four passes
     - ``search_m256``, ``search_m128``, ``search_m512``, ``search_sizes``, ``search_cycles``,
       ``search_lanes_all`` (a terminal on each of the 48 lane positions at M = 256 and the 32
       at M = 128, every statistic compared with the model)
   * - FHT, block scaling and DPDI
     - ``search_m256``, ``search_m128``, ``search_m512``, ``search_mixed``
   * - Noise estimator and thresholds
     - ``peak_noise_xi10``, ``peak_noise_xi15``, ``peak_level_rise``, ``peak_exclusion_edge``,
       ``peak_noise_ver`` and ``peak_noise_ver_random`` (Th_ver from XI_VER), ``top_noise_only``
   * - Peak manager, merging, eight candidates, ownership
     - ``peak_segment``, ``peak_collision``, ``peak_sidelobe``, ``peak_overflow``,
       ``peak_owned``, ``peak_edges``, ``peak_plateau``, ``peak_interleave``,
       ``peak_quiet_renew``, ``peak_renew_burst``, ``peak_renew_replace`` (a tombstone placed
       anew between a job's hit and its release, and in the cycle its mark is sent),
       ``peak_renew_window`` (a tombstone placed anew between the ownership scan's read and the
       decision of its hit, from the cycle before the read to the cycle of the decision, and
       for the last three hypotheses of a pass and of a job)
   * - Verification engine, 64 contexts and 8 lanes
     - ``verify_basic``, ``verify_modes``, ``verify_full64``, ``verify_backlog``,
       ``verify_basic_smem``, ``verify_full64_smem``, ``verify_rr`` (round-robin order of
       caught-up contexts across the wrap to context 0, and the 1,262-cycle wait bound),
       ``verify_rr_zero`` (contexts 0 and 1 ready with the others at 41 cycles a chip, so
       that the pointer comes back to 0 while context 0 waits), ``verify_rr_together`` (the
       same at 21 cycles a chip, where lanes fall free in consecutive cycles),
       ``verify_chipmatch`` (even and odd h at 1.28 Mcps on idle lanes, every block
       dispatched within 100 cycles of its last chip being written, blocks that read three
       ring words), ``verify_restart`` (a carrier restarts in word 1 of its 32 contexts at 21
       cycles a chip and their kills follow one a cycle, so that lanes take blocks of those
       contexts after the restart, with no dropped block and a second carrier unaffected)
   * - Verification engine at its reduced layout counts
     - ``verify_small_backlog``, ``verify_small_kill``, ``verify_small_drop``,
       ``verify_small_chipmatch``, ``verify_small_kill_smem`` (nd_verify built with
       ``LANES`` 2 and ``CONTEXTS`` 16)
   * - Verification engine across the wrap of the 32-bit chip count
     - ``verify_full64_wrap``, ``verify_modes_wrap``, ``verify_drop_wrap``,
       ``verify_pair_basic_wrap`` (the scenarios of ``verify_full64``, ``verify_modes``,
       ``verify_drop`` and ``verify_pair_basic_smem`` with every chip count starting 3 N_W
       chips short of 2^32, so that it wraps inside live contexts, under the same checks)
   * - Multi-dwell controller, PTI, MDP, reject, timeout
     - ``controller_pti``, ``controller_mdp``, ``controller_reject``, ``controller_nmd0``,
       ``controller_timeout``, ``controller_random``, ``controller_ver_rule`` (a Cpre statistic
       between Th_ver and Th_Cpre), ``controller_dp_full`` (16 full-scale words in the 36-bit
       on-time sum), ``controller_running`` (last words that pass Th_Cpre but not the CUW test
       end as running rejects with no report, tombstone or near-far comparison, and last words
       end in MDP when they fail Th_ver or lie between Th_ver and Th_Cpre, and in PTI when they
       pass both tests), ``top_endings``
   * - Running reject at word R (controller rule 2), and a context created before a preamble
       at its cell
     - ``model_running_rule``, ``controller_running``, ``top_late_start``, ``top_running_pair``
       (a real preamble's context ended running by a second terminal at its cell, a known
       failure)
   * - Displacement of a context that missed a word and never passed one
     - ``controller_displace``, ``controller_displace_wait``, ``controller_displace_guard``,
       ``controller_displace_race``, ``controller_displace_restart``, ``controller_random``,
       ``model_displace``, ``model_no_displace``, ``top_burst64``
   * - Tombstone placement in a free entry first
     - ``controller_tomb_free``, ``controller_tomb_evict``, ``model_tomb_free``, ``model_renewal``
   * - Two contexts on one burst
     - ``controller_collision``, ``controller_sidelobe``, ``controller_kill_dup``,
       ``controller_sidelobe_write`` (SIDELOBE written between two word ends),
       ``controller_dup_order`` (a word whose context the word just before it ends as a
       duplicate), ``model_block_converge_race``, ``top_collision``
   * - Estimator, CORDIC and early-late timing
     - ``back_est_cordic`` (also zero sums), ``back_est_throughput``, ``back_est_wide_sum``
       (R 16, M 512, N_W 4096 at full scale), ``model_cordic_norm``, ``model_pair``,
       ``top_timings``, ``top_quarter_mdp``, ``top_freq_edge``
   * - Scheduler and admission
     - ``search_review``, ``search_review_aligned``, ``search_overload``,
       ``back_regs_admission_model``, ``back_regs_admission_limit``, ``model_admission``
   * - Report DMA, coalescing and error status
     - ``back_dma_burst``, ``back_dma_backpressure``, ``back_dma_drop``, ``back_dma_error``,
       ``back_dma_coalesce``, ``back_dma_disable``, ``top_ring_full``, ``top_axi_error``,
       ``top_coalesce``
   * - RING_SIZE enlarged (4 to 16 at RING_WR 3) and shrunk (16 to 4 at RING_WR 3) with no
       burst in flight, then the ring moved, each AW address and RING_WR step compared with the
       ring rule
     - ``back_dma_resize``
   * - RING_BASE_LO, RING_BASE_HI and RING_SIZE refused while DMA_ENABLE is set or a burst is in
       flight, accepted from the first cycle that neither holds and while halted
     - ``back_regs_ring_lock``
   * - AXI errors on both sides of a ring wrap, and a commit while the DMA is halted
     - ``top_error_wrap``
   * - Reports waiting on stalled write channels while their carrier is disabled, and
       DMA_ENABLE cleared with a burst waiting
     - ``top_stall_disable``
   * - More reports than the block holds, and a commit while they wait
     - ``top_stall_full`` (run alone)
   * - ERROR.AXI cleared while DMA_ENABLE is clear
     - ``top_error_disabled``
   * - AXI errors while W bursts run ahead of their AW
     - ``top_error_w_ahead``
   * - RING_BASE and RING_SIZE written while reports wait with DMA_ENABLE clear
     - ``top_resize_waiting``
   * - RING_SIZE grown from 4 to 16 and shrunk from 16 to 4 slots at RING_WR 3
     - ``top_ring_enlarge``, ``top_ring_shrink``
   * - RING_SIZE written while the writes of slots 3 and 0 wait for their responses
     - ``top_ring_resize_flight``
   * - RING_BASE_LO and RING_BASE_HI written with two or more bursts unanswered
     - ``top_ring_move_flight``
   * - Ring registers written with DMA_ENABLE set, and the ring moved in a halt after an error
     - ``top_ring_move_halted``, ``top_regs``
   * - CTRL.ENABLE cleared with more reports waiting than the block holds
     - ``top_stop_full`` (run alone)
   * - GOLD_CODE written with live contexts and reports waiting on a stalled AW channel
     - ``top_code_live``
   * - GOLD_CODE written after a reconfiguration has taken effect, the restart keeping it
     - ``top_code_after_commit``
   * - GOLD_CODE written while a commit of an enabled carrier is pending
     - ``top_code_pending``
   * - Registers, shadowed configuration and counters
     - ``back_regs_apb``, ``back_regs_events``, ``back_regs_commit`` (among its cases, a
       commit that the ingress allows in the cycle of a restart waits for the next cycle),
       ``back_header``, ``top_regs``
   * - One carrier end to end
     - ``top_single``
   * - Every configuration field, events at random times, AXI backpressure
     - ``top_random_1`` to ``top_random_4``
   * - Frame ticks: the slot anchor, the job of the slot in progress dropped and counted, the
       job of the previous slot left to run, aligned ticks, ticks before slot 0, pairs
     - ``model_block_tick``, ``model_block_tick_aligned``, ``model_pair_frame_tick``,
       ``front_ingress``, ``top_frame_tick``, ``top_pair_tick``, ``top_nearfar_drop``,
       ``top_tick_random``
   * - Word lengths of 2,048 and 4,096 chips with R = 16
     - ``top_long_words`` (at CAPACITY 96, the least that admits its four carriers, so that the
       chips come 3.5 times faster in clock cycles than at 425 MHz)
   * - Chip rates of 1.28 and 2.56 Mcps
     - ``top_rates``, ``top_freq_edge``, ``top_random_2``, ``top_random_4``
   * - RING_SIZE written with RING_WR behind RING_RD, and the COUNT interrupt in every cycle
     - ``top_ring_resize``
   * - The earliest of 64 live tombstones replaced while a search job that met it is in progress
     - ``top_renew_evict``, ``top_renew_evict_long`` (run alone)
   * - The earliest of 64 live tombstones replaced while the ownership scan holds a hit on it
       across a pass boundary
     - ``top_renew_scan`` (hypothesis 45), ``top_renew_scan_pass1`` (hypothesis 93), both run
       alone
   * - SIDELOBE written between the word ends of two converging contexts
     - ``top_sidelobe_write`` (run alone)
   * - Word lengths of 2,048 and 4,096 chips at 1.28 Mcps, and R = 16 at the reset CAPACITY
     - ``top_slow_long`` (run alone)
   * - XI_VER (CFG3) reset, read-back, refusals and rule 4 at Th_ver
     - ``top_regs``, and every top-level test, whose carriers get XI_VER equal to XI_CPRE
       unless the test sets its own
   * - Displacement under churn, noise on the 16 envelope carriers at XI_CPRE 3.5
     - ``top_churn`` (run alone)
   * - Strong preambles: search threshold from Tprev and Lmax, Cpre level, near-far check,
       CUW rule, NEARFAR (CFG3)
     - ``model_nearfar_rules``, ``model_cuw_rule``, ``model_search_ref``,
       ``model_search_race``, ``model_nearfar_block``, ``model_nearfar_off``,
       ``model_nearfar_ending``, ``controller_nearfar_192``, ``controller_nearfar_new``, ``controller_nearfar_old``,
       ``controller_nearfar_first``, ``controller_nearfar_off``, ``controller_nearfar_miss``,
       ``controller_nearfar_ending``, ``controller_cuw_cpre``, ``controller_live_cpre``,
       ``controller_random_nearfar``,
       ``peak_near_prev``, ``peak_near_live``, ``peak_near_off``, ``peak_near_restart``,
       ``peak_near_drop``, ``back_regs_nearfar``, ``top_nearfar_strong``, ``top_nearfar_edge``,
       ``top_nearfar_drop``, ``top_nearfar_weak``, ``top_nearfar_carriers``, ``top_nearfar_cuw``
   * - Paired carriers: PAIR bit, refused commits, restarts at the pair's beats for every
       cause, order checks, PAIR_ORDER0 to PAIR_ORDER7, ERROR.PAIR_ORDER, VERSION and admission
       of pairs
     - ``back_regs_pair``, ``back_regs_pair_admission``, ``back_header``,
       ``front_pair_ingress``, ``top_pair_regs``, ``top_pair_swap``, ``top_pair_lost``,
       ``top_pair_tick``, ``top_pair_tick_twice``, ``top_pair_pending``, ``top_pair_sweep``, and
       ``top_pair_sweep_boundary``, ``top_pair_sweep_commit``, ``top_pair_sweep_enable`` and
       ``top_pair_sweep_code`` (run alone)
   * - Search of pairs: pass pairs, the primary's DPDI sums continued by the secondary's pass,
       jobs that wait for both rings, one job of the primary, the deadline lead of a pair job
     - ``search_pair_m256``, ``search_pair_m128``, ``search_pair_mixed``,
       ``search_pair_slow_ring``, ``search_pair_stalled_ring``, ``search_pair_restart``,
       ``search_pair_restart_issue``, ``search_pair_solo_restart_issue``,
       ``search_pair_overload``, ``search_pair_cycles``, ``top_pair_second_stop`` (a
       secondary whose beats stop)
   * - Verification of pairs: state of both branches, shared DPDI sums, readiness and dispatch
       per branch, the secondary block on the same lane, interlocked segment ends
     - ``verify_pair_basic``, ``verify_pair_basic_smem``, ``verify_pair_lastword``,
       ``verify_pair_lag1024``
   * - Allocation by live weight, displacement for single and paired candidates, paired contexts
       owned and counted on the primary
     - ``controller_weight_displace``, ``controller_pair_restart``, ``controller_random_pair``,
       and the ``weight`` tasks of ``make formal``
   * - Pair flag in report word 0
     - ``back_est_cordic``, and every top-level test with pairs (``check_pair_flags``)
   * - Paired carriers end to end
     - ``top_pair_single``, ``top_pair_mix``, ``top_pair_live``, ``top_random_pair_1``,
       ``top_random_pair_2``, ``top_pair_envelope``, ``top_pair_late_find`` and
       ``top_pair_running_reject`` (run alone)
   * - Paired carriers in the reference model
     - ``model_pair_search``, ``model_pair_word``, ``model_pair_order``, ``model_weight_alloc``,
       ``model_weight_displace``, ``model_pair_admission``, ``model_pair_report``,
       ``model_pair_restart_align``, ``model_pair_commit_refusal``, ``model_pair_sample_order``,
       ``model_pair_live_restart``, ``model_pair_frame_tick``, ``model_dual_channel``,
       ``model_dualpol_mc_quick``

Targets and invariants
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target or invariant
     - Tests or runs
   * - Full envelope for three word periods, no dropped hypothesis, no overflow
     - ``top_envelope`` (16 carriers at the operating point, 64 terminals in slot 1, half of
       them at the level of a sure report and half at -12 dB with their truth checked), and
       ``top_pair_envelope`` for eight pairs (run alone)
   * - Report within 10 µs of the last chip
     - ``top_latency``, ``top_late_find``, ``top_burst64``, ``top_envelope``, ``top_rates``,
       ``top_pair_envelope`` and ``top_pair_late_find``. The limit is checked as 4,250 cycles
       at 425 MHz.
   * - RTL bit-exact with the fixed-point model
     - Every search, peak, verify and top test compares its results with the model.
   * - At most 0.3 dB fixed-point loss at P\ :sub:`md` = 10\ :sup:`-2`
     - ``make mc`` on the model, ``model_mc_quick`` in CI
   * - Total SRAM at or below 2.5 Mbit
     - Not covered by a test. ``make synth`` mapped 75 macros (2,368,128 bits) at 20c20f5,
       the count that the tiling of each memory by the RAM wrappers gives.
   * - Every context ends exactly once within R+1 word periods
     - ``controller_timeout``, ``controller_kill_timeout``, ``controller_random``,
       ``controller_random_pair``, ``controller_pair_restart``, and the ``bound`` tasks of the
       controller proof
   * - No preamble reported twice
     - The exactly-once check of every top-level test (below), ``controller_tomb_race``,
       ``controller_tomb_renew``, and the ``own`` tasks of the controller proof
   * - False-alarm rate within the model's interval
     - ``top_false_alarm`` (candidates per job at three thresholds against limits from
       noise-only runs of the model, ``make fa-case``, with XI_VER from the file or else equal
       to XI_CPRE, and any line it cannot parse failing the test), ``top_noise_only``,
       ``peak_noise_xi10``, ``peak_noise_xi15``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - Preamble at the window edge or across a ring wrap
     - ``top_timings`` (hypotheses 0 and 191), ``top_long_words`` (hypothesis 188),
       ``top_random_1`` to ``top_random_4`` (a fifth of the terminals at hypotheses 0 to 1 and
       190 to 191, every preamble across ring wraps), ``peak_edges``, ``verify_basic``,
       ``front_ingress``
   * - Two terminals on one signature less than a segment apart
     - ``peak_segment``, ``controller_same_sig``, ``top_collision`` (55 chips apart),
       ``top_random_1`` to ``top_random_4`` (4 to 95 chips apart)
   * - CUW arriving with MD equal to N_MD
     - ``controller_cuw_md``, ``top_nmd0`` (N_MD 1), ``top_nmd3_cuw`` (N_MD 3, three words
       missed, PTI at word R and also MDP)
   * - Reconfiguration of a carrier with live contexts
     - ``controller_kill_reconfig``, ``controller_restart_tomb`` (with all 64 tombstones in
       place, a restart of the carrier at each cycle from two before to two after the word end
       of a PTI, which the restart up to that cycle turns into a reject with no tombstone),
       ``controller_restart_cand`` (a restart at each cycle from one before a candidate is
       presented to one after it is accepted, in each allocation path), ``top_reconfig``,
       ``top_random_1`` to ``top_random_4``, ``search_restart``, ``search_restart_issue`` (a
       restart at every cycle around a job's first pass and around a later pass),
       ``peak_restart``, ``peak_restart_release`` (a restart of the carrier, or of a pair's
       secondary, at every cycle around a job's release), ``peak_restart_drop`` (the same
       around the releases of a job with 5 dropped candidates and of one with 264, counted in
       two events, with no drop counted from the restart on), and for pairs ``top_pair_live``
       (pairing and unpairing with live contexts), ``controller_pair_restart``,
       ``search_pair_restart``, ``search_pair_restart_issue`` and
       ``search_pair_solo_restart_issue`` (a restart of the primary, or of the secondary alone,
       at every cycle around a pass pair)
   * - A preamble that starts at the cell of a context created before it, with N_MD >= R - 1
     - ``top_late_start``
   * - A second terminal of one signature that starts at a terminal's cell 2 to 4 words after it
     - ``top_running_pair`` (a known failure)
   * - All 64 contexts live on carriers at 5.12 Mcps with N_W 1024 at CAPACITY 166, and restarts
       with blocks waiting
     - ``top_verify_load``, ``top_verify_load_aligned`` and ``top_verify_load_commit`` (both
       run alone)
   * - 64 contexts created at the latest lag of the specification, ``N_W + 96 + δ`` chips after
       the first chip of word 1, on 16 carriers of N_W 1024 at 5.12 Mcps, where the ring margin
       is least
     - ``verify_worst_lag`` (no dropped block, the longest wait of a ready block within
       ``N_W + 95 + δ`` chips, the least margin at dispatch at least the specification's 856
       chips, and the round-robin order and the 1,262-cycle bound once every context has
       caught up)
   * - A pass accepted in the cycle in which the sweep drops its job at the deadline or at a
       pair's lead
     - ``search_expire_first``, ``search_expire_second`` and ``search_pair_expire_lead`` (the
       pass released at every cycle from 36 before to 36 after the sweep's visit, before a
       job's first pass, before its second, and before a pair's first pass pair)
   * - Two realignments of one carrier in one slot
     - ``search_realign_again`` (both in slot 3 at N_W 1024, before its job is ready. The first
       drops the job and adds 192 to DROPPED_HYPS, the second adds nothing, 192 in all, and
       every other job runs with its statistics compared.)
   * - A realignment in a slot whose start found every job entry of its carrier held
     - ``search_realign_full`` (search reads are held off from inside slot 1's job until slot
       3's job is ready, so that slot 1's job keeps a pass in flight past its deadline and slot
       4 has no entry left. DROPPED_HYPS must rise by 192 at the start of slot 4 and by nothing
       at the realignment in slot 4, and slot 3's job, which still waits for its window, must
       run with every statistic compared. The total must equal the hypotheses that were not
       searched.)
   * - Frequency offset near ±1/(2·M·Tc)
     - ``top_freq_edge`` (0.96 of the range at M of 128, 256 and 512 and each chip rate, the
       report within 1,600/32,768 of the range of the truth and equal to the model's),
       ``top_timings`` (9.7 kHz at M = 256 and 5.12 Mcps), ``top_random_1`` to ``top_random_4``,
       ``back_est_cordic``

Top-level checks
----------------

Every top-level test ends with the same checks of the harness (``dv/top/tb_env.cpp``), so a new
scenario gets them without code of its own.

Run end
~~~~~~~

Most top-level tests end their run with the run end of the harness (``run_lanes`` in
``dv/top/tb_scenario.cpp``). ``top_ring_full`` reads the ring only once at its end,
``top_error_wrap`` and ``top_error_w_ahead`` serve the ring through their own error handler,
and the port tests (``top_regs``, ``top_discards`` and ``top_reset``) stream only short runs of
samples. The run end streams every carrier of the test to the end of its
queued samples, lets the last words and reports finish for a quarter of the longest word period and
20,000 cycles more, clears CTRL.ENABLE so that every live context ends, and runs 8,000 cycles
before the last read of the ring.

The model completes a search job its search latency after the job's samples are in, a number of
chips that it works out from N_W, M and CAPACITY unless the test sets it
(``set_search_latency``), while the block completes the job in cycles. A stream that stops in
between would leave that job to the block alone. The run end therefore extends each stream once,
as it runs out, with noise (none on a carrier streamed without noise) to the chip at which the
model completes the latest job whose samples are in (``search_due``), at the carrier's chip
rate. The random scenarios extend their streams in the same way within their own run, and the
two error tests stream through the same code. What the extension leaves open is listed in
doc/known_issues.rst.

Comparison with the model
~~~~~~~~~~~~~~~~~~~~~~~~~

Each report read from the host ring is matched with a model report of the same carrier,
signature, position and slot, and its eight words are compared bit for bit. The model places
events on chip counts, and the block on clock cycles, so the specification leaves the order of
two events open when they fall close together. The model flags such events when they are
within 4,000 cycles of each other, and the comparison is loose in exactly these places.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Comparison
     - Where it is loose, and why
   * - Sequence number (word 0, bits 15:0)
     - Never compared with the model, because endings of different carriers in one window
       can reach the estimator in either order. The ring reader checks that it increases.
   * - Noise field (word 5)
     - Not compared on a report flagged ``kRaceNoise``, because a search job of the carrier
       ends near the ending and the field can hold the estimate before or after it.
   * - Other report words
     - A mismatch on a report flagged ``kRaceThreshold`` is printed and not counted, because a
       noise update of the carrier falls near one of its word ends and can change the decision.
   * - A report that the model did not predict
     - Printed, not counted, when its carrier has a ``kRaceContext``, ``kRaceOwnership`` or
       ``kRaceConverge`` flag. The first is set when the model has no free context once the
       contexts ended within the margin are taken out, the second when an ending, a word end of
       the owner or a tombstone expiry falls near an ownership check, and the third when a
       context of another signature within 2 half-chips ends a word near this one and their
       Cpre statistics differ by more than a factor of two, so that the convergence check can
       see the two word ends in either order and end either one. ``kRaceConverge`` is also set
       when a context within 192 half-chips ends a word, is created or ends near this word end
       and the near-far check between the two could go the other way in the other order
       (their levels within a factor of 1.5 of the NEARFAR ratio, or a near-far ending
       against a context that ends in that word anyway).
   * - A search job whose reference can take another value
     - The model sets ``kRaceSearch`` on a job when a context of its carrier is created, ends
       or changes its Cpre level, or when Tprev is set or cleared, within 4,000 cycles of the
       job's start, and the threshold from another value releases other candidates or owns
       other cells. ``search_moves`` gives the number of candidates and owned cells that
       change, and the contexts of the job carry the flag into their reports. The flag is
       read by the top-level harness like ``kRaceOwnership``. The window extends past the
       job's start by one pass and the search pipeline, because the thresholds are taken at
       the job's first statistic.
   * - A model report that was not seen
     - Printed, not counted, when the report carries any flag other than ``kRaceOrder``.
   * - DISCARDS, DROPPED_HYPS and OVERFLOWS (zero)
     - Always exact.
   * - DETECTS and MDPS against the reports read
     - Always exact, counting the PTI and MDP reports of the carrier in the ring, unless a
       report was dropped for a full ring.
   * - DETECTS, MDPS, REJECTS and DROPPED_CANDS against the model, and their sum against the
       contexts the model created
     - Exact on a carrier with no flag. On a flagged carrier ``top_envelope``, ``top_burst64``
       and ``top_random_1`` to ``top_random_4`` compare each counter with a range around the
       model's value (``dv/top/tb_counts.h``). Each word flagged ``kRaceThreshold``,
       ``kRaceTimeout`` or ``kRaceConverge`` and each ending flagged ``kRaceTimeout`` or
       ``kRaceContext`` can move one ending between PTI, MDP and reject, and a context that a
       flagged threshold or timeout ends early can be found once more. A job flagged
       ``kRaceContext`` can swap a context for a drop once for each context that ended within
       4,000 beats before its release, at most once per candidate, and a job flagged
       ``kRaceOwnership`` can add or remove a context for each candidate it released or had
       owned. DETECTS, MDPS and REJECTS may differ by the sum of these, and DROPPED_CANDS by the
       swaps and ownership changes alone.

Exactly once
~~~~~~~~~~~~

The harness knows every terminal that a test places in a sample stream. Each report is first
placed in the restart of its carrier in which its context ran: the latest restart in which its
slot and pos name a hypothesis of the window (0 to 191) and its final word, PW + MD, had ended
before the report was written. A report belongs to a terminal when it carries the terminal's
signature, a pos within 2 half-chips of the first chip of one of its words and a search slot
inside the preamble, so that its slot and pos name the first chip of word 0 to R (the CUW
included). This is the rule by which doc/algorithm.rst counts a preamble as found. A report
that fits two terminals of one signature goes to the one with fewer reports so far, then to the
one that started later. A terminal that gets two reports fails. With frame ticks the harness
does not know the slot starts, and a report is given by its pos alone, within 2 half-chips, to
a terminal whose preamble was on the air when the report was written. A restart clears the
tombstones, so a terminal whose preamble runs across a restart can be found once in each
restart, by a later word after the restart.

A terminal is expected, and must get exactly one report with its own ending (PTI with the CUW,
MDP without it) and M code, when all of the following hold:

* its preamble has R words and starts in the window of slot 1 or later,
* its carrier runs from its first chip until 200 chips after its last, with no restart,
* no terminal of the same signature starts within 3 chips of it, no terminal of another
  signature more than 4 dB stronger starts within 1.5 chips, and at most five others start in
  its slot,
* its Ec/N0 is at least 7.5 dB above the mean crossing E\ :sub:`0`, or at least the level
  of a sure report (below),
* on a carrier with NEARFAR above 0, its level over E\ :sub:`0` is at least 7.5 dB above that
  of every other terminal of the carrier less 10·log10(4096/NEARFAR) dB, counting each other
  terminal whose preamble is on the air from its first chip to one word period after its end,
  at any position (the near-far cost, below).

E\ :sub:`0` approximates the level at which the mean word statistic meets the higher of the two
thresholds, with ξ the larger of XI_CPRE and XI_CUW and f the offset.

.. code-block:: text

   E0 = 10 log10(1.772 ξ / (M sqrt(L - 1))) - 20 log10(sinc(f M Tc))

``make run-top_levels`` measures the model's word and CUW statistics at E\ :sub:`0` + 7.5 dB
for every N_W and M, at ξ of 5 and 10, and at no offset and 0.96 of the range. Every one lies
at least 4.5 standard deviations above its threshold (5.90 at the least, N_W 1024, M 256, ξ 5
at 0.96 of the range). If REPORT_DROPS is not zero, that many expected terminals may go
without a report. An expected terminal also passes without a report when the model flags its
context and a context of another signature within 2 half-chips for a convergence race
(``kRaceConverge``) and the block reported the other one, because either of the two can end as
the duplicate. Apart from the carriers' restarts, this is the only place where the check uses
the model. A failing terminal is printed with any report of its signature and position from a
slot outside its preamble, and with the model's record of it: the search statistic near its
hypothesis in each job of its slots with Th_Cpre, Tprev, Lmax and Th_search, and each context
at its position with its words, its ending and the contexts that were live within 192
half-chips beside it.

An expected terminal at least 11 dB above E\ :sub:`0` also has its timing checked against the
truth within 24/64 half-chip and its frequency within 2,000/32,768 of 1/(2·M·Tc), unless the
test sends a frame tick. The truth of the timing is the first chip of the preamble's word that
the report's slot found. A report with PW 1 has in its sums only the CUW-code values of its
final word, so only a PTI on the preamble's CUW is compared in this way. Any other report with
PW 1 carries the hypothesis alone, which must lie within 56/64 half-chip of the truth, and an
MDP with PW 1 must give frequency 0.

The level of a sure report is the Ec/N0 at which the preamble Monte Carlo study of ``make mc``
gives a miss rate below 10\ :sup:`-4` at the operating point of doc/algorithm.rst (N_W 4096,
M 256, R 8, N_MD 3 and its thresholds), -19.5 dB with no miss in 30,000 trials (``make
mc-deep``, with controller rule 2 on Th_Cpre). It is one
constant, ``kSureEcN0Db`` in ``dv/top/tb_levels.h``, which cites its
source, and the study's Ec/N0 is the testbench's ``Terminal::ec_n0_db``. On another carrier it moves by the difference
of E\ :sub:`0` from the study's, computed with the operating point's thresholds. A carrier has
no such level unless its words hold at least 16 segments (L >= 16), R is at least 8, N_MD at
least 3 and no threshold above the operating point's, because with fewer segments the statistic
spreads wider at the same mean and with fewer words the search has fewer chances.
``make run-top_levels`` also checks this mapping: at the sure level of N_W 2048 and 4096 with M
128 and 256, at no offset and 0.96 of the range, the model's Cpre and CUW statistics lie no
fewer standard deviations above their thresholds than the study's carrier at its level, within
0.3 for the 120 trials (at -19.5 dB the study's carrier gives 2.70 for Cpre and 2.66 for CUW, and
the others 2.58 at the least). A terminal below 7.5 dB over E\ :sub:`0` that is expected by its
sure level may end in PTI or MDP, because the study counts either as found.

The near-far cost is the one that doc/algorithm.rst states under "Strong preambles": a preamble
whose statistic lies below NEARFAR/4096 of that of another live context within 192 half-chips
is not acquired, and neither is one below NEARFAR/4096 of the carrier's largest live Cpre level
or of the previous job's largest statistic, anywhere in the window. The harness takes a
terminal's level over E\ :sub:`0` as its mean statistic in dB, so the difference of two levels
on one carrier is the ratio of their statistics. The other's NEARFAR-scaled statistic acts as
one more threshold, on every word and with no missed word allowed, so the weak terminal must
clear it by the same 7.5 dB that makes every word statistic certain to pass a threshold, and
the sure level, which counts on missed words and later search slots, does not apply to it. The
other terminal counts at any position because the search threshold covers the whole window, and
until one word period after its end because the next job takes its last word's statistic as
Tprev. The check prints the margin of each terminal that the cost leaves out, against the
other terminal that leaves the least. In ``top_random_4`` it leaves out two terminals of carrier
1 (N_W 2048, M 128, NEARFAR 127) at 1.0 dB over E\ :sub:`0`, 2.2 dB above the scaled statistic
of a terminal at 15.1 dB over E\ :sub:`0` whose preamble overlaps theirs.

A report that belongs to no terminal is a false report. The check prints each one with its
offset in chips from the strongest placed preamble within one segment that its search or words
overlap, and from the nearest one of its own signature, and counts them per carrier and word
period in three classes.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Class
     - Check
   * - MDP at word R (PW + MD = R) on a carrier with N_MD >= R - 1
     - Passes. The controller rules end every context that has not ended otherwise in MDP at
       word R when N_MD >= R - 1, so a false candidate always gives such a report.
   * - Any other false report within one segment of a placed preamble
     - Fails. doc/algorithm.rst sets no rate for false reports near a preamble.
   * - False report on noise alone
     - On a carrier at the operating point of doc/algorithm.rst, fails when the count has a
       chance below 1 % at 10\ :sup:`-3` a word period (Poisson). Elsewhere no limit is set,
       and the count is printed.

Random scenarios
~~~~~~~~~~~~~~~~

``top_random_1`` to ``top_random_4`` each draw one scenario from their seed and run its samples
for 2,000,000 cycles. The odd seeds run at CAPACITY 332, and the even seeds at 166 so that
carriers at 1.28 Mcps and words of 4,096 chips fit. Four to eight carriers get a random
configuration that admission accepts (chip rate, N_W, M, R from 4 to 16 and as long as the
stream allows, window offset), and some carry only noise. Half the draws take words of at
least 16 segments and R of at least 8 where the stream allows. A carrier with at least 16
segments a word takes XI_CPRE, XI_VER, XI_CUW and N_MD of the operating point, and any other
draws N_MD from 0 to 3, XI_CPRE and XI_CUW from 5 to 10 and XI_VER from 2.5 to XI_CPRE. Each stretch of a carrier between restarts gets two to five complete
preambles with a random signature, slot and hypothesis (a fifth of them at the window edges),
an offset within 0.97 of the range (a quarter near its ends), a level from 3 dB below to
17 dB above E\ :sub:`0` or, for 40 % of those on a carrier that has one, the level of a sure
report, the CUW on most, and now and then a second terminal of the same
signature 4 to 95 chips later or of another signature at the same timing. The AXI slave draws
AW and W ready rates from 30 to 100 %, a response latency from 40 to 1,500 cycles and gaps in
BVALID. During the run one carrier is reconfigured (R, N_MD, window offset, XI_CPRE and XI_VER) and one
is disabled for one to three words and enabled again, where the drawn carrier's stream leaves
room, seeds 2 and 3 write a new gateway code, and counters are read at random times and must
never decrease. Each action is taken with the sample source held for a few cycles, so that no
beat is taken in the cycle of the register write.

Frame ticks at random instants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_tick_random`` sends frame ticks at instants drawn from the seed and compares every report
and counter with the model, DROPPED_HYPS exactly. Each instant is aimed at the slot timing of one
carrier, and the test prints every tick with what it meets on each carrier, and the count of each
kind at the end. It fails when a kind below is never met.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Setting
   * - Carriers
     - Carrier 0 (5.12 Mcps, N_W 1024, M 256, WINDOW_OFFSET 0), carrier 2 (2.56 Mcps, N_W 1024,
       M 128, R 5, offset 263), carrier 3 (2.56 Mcps, N_W 1024, M 512, offset 545), carrier 5
       (5.12 Mcps, N_W 2048, M 256, offset 1654) and the pair of carriers 6 and 7 (5.12 Mcps,
       N_W 1024, M 256, offset 333, secondary beats 12 cycles behind), R 4 unless given, N_MD 1,
       the recommended NEARFAR, CAPACITY 128. A tick anchors every carrier at once, and the
       offsets end the carriers' windows at different times, so that no search job waits
       behind another past the model's race margin (see the known issue of the noise field and
       queued search jobs).
   * - Terminals
     - 5 to 7 dB above the crossing level, below the level at which the exactly-once check
       expects a report, because that check places the windows by the restart. One is placed
       after each tick on most carriers at a hypothesis from 6 to 184 of the first window that
       its samples have not reached, at most three on the air on a carrier. The samples are
       made as the run goes so that terminals follow the new slot timing.
   * - Instants
     - One before the first slot 0 of carrier 5, then three shuffled groups of four, each after
       100,000 quiet cycles so that jobs complete and contexts start: aligned; 2 to 96 chips
       into a slot; mid-slot; in the last 96 chips; on a slot boundary (one chip before, on
       chip 0 or 1, or on chip 95 or 96 of a slot); a moved tick followed by one to three more
       up to its slot 0, at least once in the same chip; an aligned tick followed by a moved
       one in the same slot, before or on its slot 0; and ticks aimed at the pair, a few cycles
       after the primary's beat and ahead of the secondary's
   * - Kinds met
     - Before the first slot 0, again before a new slot 0, moved after an aligned tick, at the
       chip of the last tick, aligned, moved in the first 96 chips, mid-slot, in the last 96
       chips, on a slot boundary, and between the two beats of a pair's instant
   * - Checks
     - Reports and every counter against the model, and DROPPED_HYPS also against the tick
       rule counted by the test (192 for each moved tick that meets a slot in progress, where an
       aligned tick leaves the slot in progress)

On seed 1 the test sends 19 ticks in about 850,000 cycles, and the block, the model and the
tick rule agree (eight reports, DROPPED_HYPS of 3,456, 2,112, 1,728, 1,344 and 2,496 on carriers
0, 2, 3, 5 and 6). At commit 87666b1, before the mend of frame-tick handling, it fails with 8
errors. There the block adds 192 for each of the 27 moved ticks that meet a carrier again before
its new slot 0, so DROPPED_HYPS reads 2,880, 3,072, 3,456 and 3,456 on carriers 2, 3, 5 and 6.
The test also found that the model dropped nothing for a moved tick after an aligned one in the
same slot, which left it 192 short on each carrier where that happened.

Ring resize, tombstone replacement and churn
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_ring_resize`` reads and leaves reports in a ring of four slots until RING_WR (2) is behind
RING_RD (3) with three reports unread, then stops the carriers and the DMA. It writes RING_SIZE,
RING_RD and COAL_COUNT in turn, with legal and refused values, and checks PSLVERR, the pointers
read back, INT_STATUS.COUNT and o_irq in every cycle. An accepted write changes the unread count
``(RING_WR - RING_RD) mod RING_SIZE`` from the edge that ends its access phase, and o_irq must
follow in the second cycle after the access cycle. RING_SIZE leaves both pointers as they are, so
growing the wrapped ring from 4 to 16 slots raises the unread count from 3 to 15. The test then
reads the three reports, grows the empty ring to six slots and checks that the next four reports
take slots 2 to 5.

``top_renew_evict`` ends 64 preambles within one word, so that all 64 tombstones are live. The
earliest is left by the PTI ending of a four-word preamble, and the search of slot 6 meets it on
one more word at that cell. A preamble still running at word R would end as a running reject and
leave no tombstone, so the word of slot 6 is a transmission of its own. While that search runs, a late carrier (its chip count starts later) ends a
one-word preamble in PTI, and the new tombstone replaces the earliest. Whether the search met the
old tombstone before the replacement is free, and the test prints which. No search meets the new
tombstone, so it must expire 2·N_W chips after its ending, and a word at its position after the
expiry must be given a context, which is seen as one more REJECTS of the late carrier.
``TOP_ARGS=+evict_shift=<chips>`` moves the replacement. ``top_renew_evict`` uses N_W 1024 on 16
carriers at 5.12 Mcps, where the later word is searched about 2,900 cycles after the expiry and
the search job that met the old tombstone is short. ``top_renew_evict_long`` uses N_W 4096 on
eight carriers and a late carrier at 2.56 Mcps, where the later word is searched about 4,800
cycles after the expiry, well inside the 11,000 cycles from the replacement to the end of the
long search job.

``top_renew_scan`` places the replacement where the ownership scan still holds its hit on the
old tombstone. The scan reads the table for a hypothesis and decides it three hypotheses later,
so for the last hypotheses of a pass the decision waits for the next pass's statistics, a whole
pass of N_W + 25 cycles. Eight carriers at N_W 4096 and 5.12 Mcps end 64 preambles within one
word, and carrier 0's four-word preamble at hypothesis 45 (93 in ``top_renew_scan_pass1``) ends
first. The search of carrier 0 slot 6 meets one more word at that cell in pass 0 (pass 1), and a late
carrier (N_W 1024, 5.12 Mcps, R 4) ends a one-word preamble at hypothesis 186 in the middle of
the following pass, so that its tombstone replaces the old one between the scan's read of the
hit and its decision. By the specification the hit belongs to the replaced tombstone and the new
one is not renewed, so a second one-word preamble at the same position in slot 4 of the late
carrier, searched about 55 chips after the new tombstone expires, must be reported. A renewal at
the release of carrier 0's search (at least 74 chips of the late carrier after the replacement)
would hide it. The model decides a job's ownership at once, so the test gives it carrier 0's
search latency between the read and the replacement (``set_search_latency``).
``TOP_ARGS=+scan_h=<h>`` and ``+scan_shift=<chips>`` move the hit and the replacement.

``top_sidelobe_write`` gives one carrier (N_W 1024, M 256, R 4, 5.12 Mcps at CAPACITY 2656, so
664 cycles a chip) a preamble at hypothesis 61 and one 6.6 dB weaker on another signature at
hypothesis 63. Their Cpre ratio, about 0.22, lies between the SIDELOBE values 0x80 and 0x18. The
search runs at 0x80, and SIDELOBE is written to 0x18 400 cycles after the model's word end of
the strong context and before the weak one's, one chip later. The strong context scaled its
statistic by 0x80, so by the specification the weak context ends as a duplicate at its first
word end (REJECTS 1), the search of slot 2 finds it again, and it is reported from slot 2 with
PW 3. Scaling both sides by the SIDELOBE in force would keep the weak context and report it from
slot 1. The model's race margin is set to zero in this test, because the two word ends are one
chip apart on purpose.

``top_slow_long`` runs N_W 2048 (M 256) and N_W 4096 (M 512) at 1.28 Mcps with R 4, and R 16 at
5.12 Mcps with N_W 4096 (M 256) and N_W 1024 (M 128), all at the reset CAPACITY of 332. Each
carrier has one preamble, two ending in PTI and two in MDP, and the run compares every report and
counter with the model and the truth.

``top_churn`` runs the envelope carriers (16 at 5.12 Mcps, N_W 4096, M 256, R 8, N_MD 1) for 14
word periods of noise at XI_CPRE 0x38, with four preambles at -12 dB in slot 5. The false
candidates fill the 64 contexts from the fourth word period on, and most of them are displaced.
The 16 search jobs of a word queue for about 263,000 of its 340,000 cycles, so the test gives the
model each carrier's search latency in that queue (``set_search_latency``) and streams past the
last job. It prints the counters and the model's every word period, compares every report and
counter with the model, and checks that DROPPED_HYPS, OVERFLOWS and REPORT_DROPS stay zero, that
the endings and dropped candidates add up to the model's candidates (unless the model flags an
ownership race), that every report comes within 4,250 cycles, and that a preamble sent after the
carriers stop is reported, so that no context is left held. REJECTS counts every reason
together, so the displacements are counted in the model.

Errors, stalls and resets on the report path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run carriers at 5.12 Mcps with N_W 1024, M 256 and R 4 at the least CAPACITY that
admits them, so the search jobs of carriers with one window timing queue behind each other for
up to about 17,000 cycles. Each test gives the model that wait (``set_search_latency``), because
otherwise the noise field of a report ending in the wait can hold the estimate before the job
where the model has the one after it.

``top_error_wrap`` runs two carriers whose reports end in pairs, once a slot, and a noise
carrier into a ring of four slots. The testbench answers an error in place of the slave's OKAY
(SLVERR, DECERR and EXOKAY in turn) to the first write of slots 3 and 0 in a lap (twice each)
and to a fifth of the other writes (four at most), and fills each failed slot with the poison
pattern again. A RING_WR that moved over a failed report therefore shows a slot that was never
written. Software polls every 1,000 cycles and checks that RING_WR holds while ERROR.AXI is set.
2,500 cycles into each halt it commits the noise carrier without touching ERROR, checks that
ERROR.AXI, STATUS.DMA_HALTED and RING_WR are unchanged, and then clears ERROR.AXI. All eight
reports must arrive once and in order, equal to the model's, with REPORT_DROPS at zero.

``top_error_disabled`` answers the first report's write with SLVERR 3,000 cycles after it and
clears DMA_ENABLE while that burst is outstanding. Software clears ERROR.AXI with DMA_ENABLE
still clear, and for the next 20,000 cycles, while a second report ends, neither AWVALID nor
WVALID may rise and RING_WR must stay at 0. Once DMA_ENABLE is set, both reports must arrive in
order, equal to the model's.

``top_resize_waiting`` lets four reports of one carrier end with DMA_ENABLE clear, then moves
RING_BASE and shrinks RING_SIZE from 16 to 5 slots. Once DMA_ENABLE is set, the four reports
must take slots 0 to 3 of the new ring, with no write outside it and no drop, equal to the
model's.

``top_ring_enlarge``, ``top_ring_shrink``, ``top_ring_resize_flight``, ``top_ring_move_flight``
and ``top_ring_move_halted`` write RING_BASE_LO, RING_BASE_HI and RING_SIZE as software must.
DMA_ENABLE is cleared first, each write is retried every 200 cycles until it is accepted, and
the old ring is read up to RING_WR before the new one is used. Every try must be refused while
DMA_ENABLE is set or a burst is in flight at the ports (AW or a W beat presented, no response
yet), and accepted otherwise. A try within 4 cycles of a burst starting or being answered may go
either way and is only logged. In every one of these tests each slot that RING_WR passes must
hold its report, equal to the model's, and no slot may be read unwritten.

``top_ring_enlarge`` grows a ring of four slots to 16 at RING_WR 3, and the next reports must
take slots 3 to 5. ``top_ring_shrink`` shrinks a ring of 16 slots to four at RING_WR 3, and the
next six reports must take slots 3, 0, 1, 2, 3 and 0 with no drop. ``top_ring_resize_flight``
answers every write 4,000 cycles after its data and grows a ring of four slots to 11 while the
writes of slots 3 and 0 wait for their responses. ``top_ring_move_flight`` answers 1,500 to
3,000 cycles after the data and moves the ring twice with two or more bursts unanswered, once
low word first and once high word first. ``top_ring_move_halted`` writes RING_BASE_LO,
RING_BASE_HI and RING_SIZE with DMA_ENABLE set, then fails the write of slot 4 and delays the
next response by 3,000 cycles. In the halt it moves the ring and shrinks it to eight slots once
the responses are in, clears ERROR.AXI and sets DMA_ENABLE, and the reports from slot 4 on must
be written again at slot 4 of the new ring.

``top_error_w_ahead`` takes AW in 8 % of cycles and W in every cycle, answers in 40 cycles, and
fails the first writes of ring slots 0 and 5, while fifteen reports of three carriers end
together, so that an error response comes while a W burst is ahead of its AW (at most one
burst ahead in this test). Every W burst must get its AW, so that the slave pairs no rewrite
with stale data, and all fifteen reports must arrive once and in order, equal to the model's.

``top_stall_disable`` holds AW and W ready low while fifteen reports of three carriers end. It
commits a disable of carrier 2 while its five reports wait, and the commit must take effect at
the carrier's next slot boundary. It then clears DMA_ENABLE with a burst waiting and releases
the slave, and at most that burst may complete. Carrier 2 is enabled again with one more
preamble and DMA_ENABLE is set, and all sixteen reports must arrive, equal to the model's.

``top_stall_full`` keeps DMA_ENABLE clear while seven carriers end thirty-five reports within a
few chips, more than the 32 that the block holds, so the estimator and then the controller
stall. A commit of carrier 6 must take effect at its next slot boundary within one word period
while the reports wait. Once DMA_ENABLE is set, all thirty-five reports must arrive, equal to the
model's, and DROPPED_CANDS must stay within the range of the model's value, so that a candidate
release cut short by the stall would show.

``top_stop_full`` ends thirty-five reports of seven carriers with DMA_ENABLE clear, as
``top_stall_full`` does, then stops the samples and clears CTRL.ENABLE while the estimator and
the controller are stalled. Every carrier must stop. The endings came before the stop, so once
DMA_ENABLE is set all thirty-five reports must arrive, equal to the model's. Carrier 0 is then
enabled again and must report one more preamble.

``top_code_live`` holds the AW channel while three carriers each end a preamble from slot 1 and
verify a second one from slot 3, and writes GOLD_CODE in the middle of slot 6. The three earlier
reports must arrive and none from slot 3, whose contexts end as rejects. Two of the restarted
carriers then find a preamble of the new code.

``top_code_after_commit`` reconfigures a running carrier (R 4 to 5, N_MD 1 to 2,
WINDOW_OFFSET 100 to 300), lets the commit take effect, stops the samples and writes GOLD_CODE.
With no further commit, a preamble of the new code is placed by the new configuration. Its
report must name slot 1 and its position under WINDOW_OFFSET 300, with PW + MD equal to 5, equal
to the model's.

``top_code_pending`` commits a new configuration of a running carrier (R 5, WINDOW_OFFSET 100
to 300) with its samples stopped, so that the commit stays pending, and writes GOLD_CODE. The
specification does not list this meeting. The model keeps the commit pending across the code
restart and applies it at the restarted carrier's first slot boundary, 100 chips later, and the
test places a preamble of the new code by that reading. Its report must equal the model's.

``top_reset_burst`` holds AW and W until the first report burst is presented, lets one W beat
through, and resets the block with the AW and the second beat waiting. In the first cycle after
the reset the testbench drives BVALID with SLVERR, though no burst is outstanding, and the block
must take and ignore it (ERROR, STATUS.DMA_HALTED and RING_WR stay zero). Two preambles after
the reset must take ring slots 0 and 1 with sequence numbers 0 and 1.

``top_reset_full`` lets four carriers end thirty-six reports in two slots with DMA_ENABLE
clear, stops the samples and resets the block. After the reset one carrier gets one preamble,
and its report must be the only burst, in ring slot 0 with sequence number 0, so that no report
held before the reset comes out after it.

Running reject and verification load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_late_start`` runs two carriers at 5.12 Mcps with N_W 2048, M 128, R 4 and N_MD 3 at
CAPACITY 166. A one-word burst at -6 dB in slot 1 creates a context at one cell, and a preamble
of the same signature starts at that cell in slot 3 on carrier 1 (as in the known case of
``top_random_2``) and in slot 2 on carrier 5. The context reaches word R while the preamble
runs, so by controller rule 2 it must end as a running reject, and the search of slot 5 must
find the rest of the preamble. On each carrier the test expects exactly one report, of the
preamble's signature, from a slot inside the preamble (slot 5, with its timing and frequency),
no report from slot 1, REJECTS of at least 1, DETECTS 1 and MDPS 0, all equal to the model's.

``top_running_pair`` runs three carriers at the operating point with the recommended NEARFAR
(71) at CAPACITY 64, which shortens the run. On each carrier terminal A at -6 dB starts at
one cell in slot 1, and terminal B of the same signature starts at that cell 2, 3 or 4 words
later at -3 dB. B's offset lies 1,250 Hz from A's, one turn a word period, so that the cross
terms of the two cancel in the DPDI sum of a word. Both terminals are expected by the
exactly-once rule above, so the test expects two reports at the cell on each carrier. By
controller rule 2 A's context ends as a running reject at its word R, where B's word passes
Th_Cpre and beats A's CUW, and the only report is B's PTI from slot 9. The test fails for that
reason (doc/known_issues.rst), and its reports must still equal the model's.

``top_verify_load`` runs nine carriers at 5.12 Mcps with N_W 1024 and M 256, the most that
admission accepts at CAPACITY 166. Carrier 2 takes the configuration of the known case of
``top_random_2`` at TOP_SEED=27 (R 13, N_MD 2, XI_CPRE 0x52, XI_VER 0x40, XI_CUW 0x66), so that
noise creates contexts there too. Eight carriers get three one-word bursts at -6 dB in every
slot, each creating a context that ends as a missed reject, so that all 64 contexts are live
for about a third of the run, and carrier 8 carries one preamble of R 8. The gateway code is
written three times with 48 to 64 contexts live, 14, 150 and 600 chips before a slot boundary
of carrier 2, and each stretch of the streams carries the code in force. For 8,000 cycles
after each restart the test reads DROPPED_HYPS every 250 cycles and prints when a count
appears. Verification must lose no block, so DROPPED_HYPS of every carrier must equal the
model's, which has none from verification, and the test fails if the model never holds 64 live
contexts. ``top_verify_load_aligned`` runs the
same load with no restart, every carrier at WINDOW_OFFSET 796 and the bursts at even
hypotheses, so that the search jobs of a slot queue behind each other and their contexts start
with the longest backlog of ready blocks. ``top_verify_load_commit`` commits carrier 2 14 chips
before its slot 13 instead, so that it restarts alone.

Frame ticks
~~~~~~~~~~~

A frame tick moves the slot timing when its slot 0 does not start where the carrier's next
slot would have started, and the interface specification (Frame tick) then drops the search
job of the slot in progress and counts its 192 hypotheses. The tests below other than
``top_frame_tick`` run one carrier at 5.12 Mcps with N_W 1024, M 256, R 4 and N_MD 1 at
CAPACITY 40 (10 cycles a chip). Each tick is sent one cycle after the beat of the first sample
of its chip, and the test checks that the model's chip count at the tick is that chip.
DROPPED_HYPS is read 300 cycles after every tick and at the end of the run, and each read must
equal both the model's count and the count that the rule gives. A terminal at -8 dB starts in
slot 1 of the timing of the last tick, and the samples run eight word periods past that slot
start. It must give exactly one report, a PTI with PW + MD equal to R, whose slot, position,
timing and frequency are checked against the truth under that timing, and every report and
counter is compared with the model.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Scenario and checks
   * - ``top_frame_tick``
     - Two carriers at CAPACITY 332. One tick in the middle of chip S_3 + 300 of carrier 0,
       while the context of its preamble from slot 1 verifies word 2. The preamble gives one
       report, equal to the model's.
   * - ``top_tick_moved_twice``
     - WINDOW_OFFSET 200, so slot 1 starts at chip 1224. A tick at chip 1724, 500 chips into
       slot 1, places slot 0 at chip 1924 instead of slot 2's 2248, which drops the job of
       slot 1 (DROPPED_HYPS 192). A second tick at chip 1824, before that slot 0, must drop
       and count nothing, so DROPPED_HYPS stays 192. A block that still takes slot 1 as in
       progress after the first tick reads 384.
   * - ``top_tick_aligned_moved``
     - WINDOW_OFFSET 260. A tick at chip 2048 in slot 1 places slot 0 at chip 2308, where
       slot 2 would have started, so it drops nothing and slot 1 stays in progress
       (DROPPED_HYPS 0). A moved tick 150 chips later, still in slot 1, drops the job of
       slot 1 (DROPPED_HYPS 192).
   * - ``top_tick_moved_many``
     - WINDOW_OFFSET 170. A tick at chip 60, before the first slot 0, counts nothing and
       places slot 0 at chip 230. A tick 400 chips into slot 1 (chip 1654) drops its job, and
       three more at chips 1690, 1740 and 1800, each before the slot 0 of the tick before it,
       count nothing. DROPPED_HYPS must read 0, 192, 192, 192 and 192 after the five ticks.
       A block that counts each of the three reads 384, 576 and 768.

Restart at a candidate release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A restart discards the carrier's search job, and no candidate of that job may make a context
after the restart. ``top_restart_release_1`` to ``top_restart_release_4`` restart one carrier, and
``top_restart_release_5`` one pair, at every edge around the release of a job's candidates,
first with a GOLD_CODE write and then by clearing CTRL.ENABLE. Each test runs one setup of the
table, and each edge starts from the same state two cycles before it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Setting
   * - Carrier
     - 5.12 Mcps, N_W 1024, M 256, R 4, N_MD 0, XI_CPRE and XI_CUW 0x50, XI_VER 0x28,
       NEARFAR 0, AGC_TARGET 0x50 with AGC_FREEZE and AGC_GAIN_INIT 0x0C00.
       CAPACITY 24 (6 cycles a chip), SEARCH_CFG 0x00044030 and NOISE_FLOOR 1.4 times the
       model's estimate after a first job on noise alone.
   * - Terminals
     - Six at -6 dB against noise of 8 LSB per component, each with its own signature, starting
       in slot 0 near hypotheses 8, 37, 66, 95, 124 and 153. The job of slot 1, the first with a
       valid estimate, releases six to eight candidates, one every four cycles.
   * - Setups
     - Carriers 3, 6, 11 and 15 with WINDOW_OFFSET 1, 14, 27 and 40, each with its own
       signatures, hypotheses and new gateway code. The pair of carriers 4 and 5 takes
       WINDOW_OFFSET 9 and CAPACITY 40 (10 cycles a chip), each terminal split evenly between
       the branches, and the secondary's beat of an instant 2 cycles after the primary's.
   * - Sequence
     - Samples from E0 + 4, where E0 is the edge of the CTRL write that sets ENABLE. After a
       GOLD_CODE write at edge E, REJECTS is read at E + 300 (A), CTRL.ENABLE is cleared at
       E + 400 and REJECTS is read at E + 700 (B). After CTRL.ENABLE is cleared at E, REJECTS
       is read at E + 80, ENABLE is set at E + 100, and the sequence goes on as for GOLD_CODE.
   * - Edges
     - Every edge from E0 + 17,380 + 5 * WINDOW_OFFSET (E0 + 30,230 for the pair) to 160
       edges later. The test fails unless A is 0 at the first edge and, at the last, equals
       the contexts that the job makes when the carrier runs on without a restart, so the sweep
       must span the release.
   * - Checks
     - B equals A at every edge, and after a stop REJECTS keeps its count from E + 80. The
       model must give the same. The test prints the model's A, which runs ahead of the block's
       where the model has completed the job and the block has not.

The edges of a setup share the run up to the sweep. The test forks the simulation two cycles
before each edge, and the child runs the restart, the reads and the stop, passes A and B back
through a pipe and leaves with ``_exit``, so that it writes no coverage file. Each test sweeps
161 edges for each cause and takes about 45 seconds on one core.

Paired carriers
---------------

The unit tests of pairs compare with the reference model's pair functions (``search_stats_pair``
and ``word_stats_pair``) or with a model of the rules written in the testbench. The top-level
tests run ``Env::use_pairs``, which drives both branches of each pair through the two-branch
channel generator in the sample order of doc/interface.rst, and end with the checks of every
top-level test. ``check_pair_flags`` also requires the pair flag on exactly the reports that the
model flags, and on even carriers only.

.. list-table:: Unit tests of pairs
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Scenario and checks
   * - ``back_regs_pair``
     - VERSION 0x00010100, PAIR_ORDER0 to PAIR_ORDER7 and ERROR.PAIR_ORDER after reset and in
       the first access after it, PAIR stored in the shadow, PAIR on an odd carrier refused, a
       pairing commit with CTRL.ENABLE clear taking effect on both carriers at once, the
       secondary's commits refused and its NOISE, STATUS and GAIN, restarts at the primary's
       beat and the secondary's next beat, a pairing commit refused while the secondary's
       commit is pending in all four orders of disabling or other commit and boundary, the
       secondary's commits refused between the two restarts, a code write that keeps a commit
       pending at and off the boundary, a cause while the secondary waits, causes that wait
       together, CTRL.ENABLE cleared with the secondary waiting, every PAIR_ORDERk counted,
       cleared by a write, meeting a write and an event, and wrapping
   * - ``back_regs_pair_admission``
     - Eight pairs at the envelope admitted, then 300 random single, pairing and unpairing
       commits against the admission formula with each pair counted once with Q doubled
   * - ``front_pair_ingress``
     - nd_ingress with nd_regs. A restart by each of the four causes with the cause's edge at
       each of the 41 cycles of a 5.12 Mcps beat: one restart of each branch, the primary's just
       after its restart beat and the secondary's just after its next beat, the first chip of
       each ring from the next instant, and no slot event or realign of the secondary. The
       specification's order sequence, a lost and a repeated secondary beat, no count after
       CTRL.ENABLE is cleared or after a reset, and frame ticks between the two beats of an
       instant and at the edge of a primary beat
   * - ``search_pair_m256``, ``search_pair_m128``
     - One pair at N_W 1024 and M 256, and at N_W 2048 and M 128 (32 lanes, six pass pairs),
       with terminals on both branches at independent gains. Every statistic and peak is
       compared with the model. In every search test each primary pass must be followed at
       once by the secondary's pass over the same hypotheses, and a job's first pass must wait
       until both rings hold its window.
   * - ``search_pair_mixed``
     - A pair at N_W 2048 and M 256 beside a faster single carrier at M 128, whose jobs set
       the pair's job aside between pass pairs and meet its passes across the M change
   * - ``search_pair_slow_ring``
     - The secondary's chips come 40 chips after the primary's, so every job waits for the
       secondary's ring
   * - ``search_pair_stalled_ring``
     - The secondary's chips stop inside slot 2 while the primary's run on. The jobs of slots 0
       and 1 run, and no later job may start a pass. Each of slots 2 to 8 must be dropped with
       its 192 hypotheses once the primary's ring reaches chip ``S_k + 2 N_W + 81``, within one
       sweep.
   * - ``search_pair_restart``
     - A pair restarted in mid-job, the secondary 30 cycles after the primary, cuts a pass pair
       and aborts the job, beside a single carrier that runs on
   * - ``search_restart_issue``, ``search_pair_restart_issue``,
       ``search_pair_solo_restart_issue``
     - The setups of ``search_restart`` and ``search_pair_restart``, run from reset once for
       every restart delay of a sweep. ``search_restart_issue`` sweeps the restart of a single
       carrier over 19 cycles around the first pass of its slot 2 job and 19 around the second
       pass of its slot 1 job. ``search_pair_restart_issue`` sweeps the primary's restart over
       19 cycles around the secondary's pass of a pass pair and 19 around the primary's pass
       before it. ``search_pair_solo_restart_issue`` sweeps a restart of the secondary alone
       over the same cycles, with the pair restarted 30 cycles later. At every delay no pass of
       the restarted carrier's job, or of either branch of the pair, may issue after the
       restart, and no job may be announced from such a pass. Every job of the old run must end
       exactly once, no job state may be live at the end, and DROPPED_HYPS must equal the
       hypotheses of the missed deadlines. Each sweep must contain a delay at which a pass of
       the kind named issues in the restart's own cycle, so that the delay before it restarts
       the carrier one cycle ahead of that pass.
   * - ``search_expire_first``, ``search_expire_second``, ``search_pair_expire_lead``
     - The testbench input ``i_pass_hold`` holds the pass handshake, from reset or from the
       first pass of carrier 0's slot 0 job, until a release cycle. Each run starts from reset
       on a new model. A first run releases the pass 64 cycles after the sweep's visit that
       drops the job and finds the cycle of that visit, and the others release it at every
       cycle from 36 before the visit to 36 after it. ``search_expire_first`` holds the first
       pass of a job at M 256 over its deadline, ``search_expire_second`` the second pass of a
       job at M 128 whose first pass is done, and ``search_pair_expire_lead`` the first pass
       pair of a pair's job over its lead of ``2 * N_W + 306`` cycles, at CAPACITY 64 and 16
       cycles a chip. A second carrier's first job becomes ready after the visit. At every
       release no assertion may fire, and assertions are counted there rather than ending the
       run. DROPPED_HYPS for the job must equal the hypotheses it did not search (48 or 32 a
       pass, 192 for a job dropped whole), nothing else may be dropped, every announced job
       must end or abort, and a later job must start in each job state after the visit. In at
       least one release the pass must be ready to issue in the visit cycle but for the
       sweep's hold and must not issue, and the releases must include a pass issued before the
       visit and one never issued.
   * - ``search_pair_overload``
     - Three pairs at N_W 4096 need more than the correlator gives at 11 cycles a chip, so pass
       pairs are dropped. The hypotheses counted as dropped must equal those that the jobs did
       not search.
   * - ``search_pair_cycles``
     - Three pairs in phase keep the correlator busy. A pair job must cost at most
       ``8 * (N_W + 25)`` cycles.
   * - ``verify_pair_basic``, ``verify_pair_basic_smem``
     - Pairs at N_W 1024 and 4096 with hypotheses 0, 1, 191 and others, branch splits from 0.2
       to 0.9, and a pair whose secondary lags by ten chips, so that its secondary blocks are
       often not ready when the primary's block ends, beside single carriers. Every word
       statistic is compared with the model. The second test reads through nd_sample_mem.
   * - ``verify_pair_lastword``
     - Finding 20 at N_W 4096 (design review): 24 caught-up paired contexts and 8 paired
       contexts created 0.8 word into word 1, 83 cycles a chip. Caught-up blocks from a pick
       must wait at most 1,262 cycles and secondary blocks on the same lane at most 1,411,
       with at least 100 of each measured, and the late contexts must catch up.
   * - ``verify_pair_lag1024``
     - The same at N_W 1024, the late contexts created 1,128 chips after the first chip of word
       1, with no block dropped
   * - ``controller_weight_displace``
     - 24 paired and 16 single contexts at live weight 64, six of them displaceable. A paired
       candidate while every context is in its first word is dropped. Then a paired candidate
       displaces one paired context, a single one a paired context, a paired one at weight 63
       one single context, a paired one at 64 two single contexts together, the next is dropped
       with nothing displaced, and the last single one displaces one. The displaced contexts,
       the contexts taken and the weight limit are checked.
   * - ``controller_pair_restart``
     - Paired contexts of two pairs and single ones of a third carrier. A restart of a primary
       ends its paired contexts at once, and an unpairing commit with a paired context live
       ends it. Every ending is counted on the primary, and a later context of the former
       primary is single.
   * - ``controller_random_pair``
     - ``controller_random`` with four pairs, each secondary's candidates given to its primary
   * - ``back_est_cordic``
     - Among its cases, endings of pairs and of single carriers on even and odd carriers, with
       word 0 compared with the model

.. list-table:: Top-level tests of pairs
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Scenario and checks
   * - ``top_pair_regs``
     - PAIR_ORDERk after reset and after a write, PAIR stored in every shadow CFG0, refused
       commits, a pairing and an unpairing commit with CTRL.ENABLE clear, the secondary's
       STATUS, NOISE and GAIN, its own commit after the pair, and a reset with a pair in force
   * - ``top_pair_single``
     - One pair with two terminals at -8 dB, one split evenly and one 3:1
   * - ``top_pair_mix``
     - Two pairs (one at a 3:7 split, one with the secondary's beats 17 cycles late) beside
       three single carriers, with the same signatures and timings on pairs and single
       carriers
   * - ``top_pair_tick``
     - A frame tick between the primary's and the secondary's beat of one instant. The preamble
       gives one report, equal to the model's.
   * - ``top_pair_tick_twice``
     - The two moved ticks of ``top_tick_moved_twice`` on the pair of carriers 0 and 1, each one
       cycle after the primary's beat and one cycle ahead of the secondary's. DROPPED_HYPS of
       the primary must read 192 after each tick and at the end, and that of the secondary 0.
       The preamble on both branches gives one report with the pair flag, from slot 1 of the
       second tick's timing.
   * - ``top_pair_swap``
     - The primary's beat of one instant sent ahead of the secondary's beat of the one before.
       PAIR_ORDER2 must end at 3 with ERROR.PAIR_ORDER set, the preamble is still found, and a
       write and a write of one clear them.
   * - ``top_pair_lost``
     - A lost secondary beat counted as in the model (at least 200 beats), a realigning commit
       with the same configuration that stops the count, a preamble found after it, and a
       repeated primary beat
   * - ``top_pair_second_stop``
     - The secondary's beats stop 800 chips after slot 2's window is complete in both rings,
       at 14 cycles a chip, and the primary runs on for eight word periods with a strong
       preamble on it alone. Every later job of the pair must be dropped at its deadline (192
       DROPPED_HYPS each), NOISE must keep the model's value after slot 2's job, no context or
       report may follow, OVERFLOWS must stay 0, and PAIR_ORDERk must count every primary beat
       after the first one that follows the secondary's last, as the model does.
   * - ``top_pair_live``
     - Two single carriers with live contexts paired, the pair ended with a paired context
       live, and the secondary run again on its own commit. REJECTS of both carriers and the
       reports are compared with the model.
   * - ``top_pair_pending``
     - Finding 22: a disabling or other commit of the secondary pending with its boundary
       before or after the primary's. The pairing commit is refused while it is pending and
       admitted after it, and the secondary's commits are refused while the pairing commit is
       pending and while the pair is in force.
   * - ``top_pair_sweep``
     - Finding 21: each of the four restart causes at each cycle of an 8-cycle beat. After each
       restart the pair's noise estimate, which a branch one sample early or late would change,
       PAIR_ORDER0 and the secondary's ACTIVE_CFG0 are compared with the model, and the model's
       restart beat must be the first primary beat at or after the cause's edge, or the beat
       that completes the chip before the slot start
   * - ``top_pair_sweep_boundary``, ``top_pair_sweep_commit``, ``top_pair_sweep_enable``,
       ``top_pair_sweep_code``
     - The same, one cause each at every cycle of a 5.12 Mcps beat at CAPACITY 332 (41
       offsets). Run alone.
   * - ``top_pair_envelope``
     - Eight pairs at the operating point and CAPACITY 332, four terminals on each, two at the
       level of a sure report and two at -12 dB with their truth checked. No dropped
       hypothesis or overflow, at least 32 paired contexts live together for three word
       periods in the model, and the report latency is measured. Run alone.
   * - ``top_pair_late_find``
     - Finding 24: 24 paired contexts on six pairs and eight preambles on pair 7 first searched
       at their word R, at N_W 4096 and CAPACITY 332. The report latency is measured. Run
       alone.
   * - ``top_pair_running_reject``
     - Finding 20: eight pairs at N_W 1024 with the L 4 thresholds of a pair. On pair 0 a
       terminal at h 46 and one at its cell three words later and 3 dB stronger, so the first
       one's context ends as a running reject, while eight new paired contexts on pair 7 catch
       up. The reports at the cell must equal the model's. Run alone.
   * - ``top_random_pair_1``, ``top_random_pair_2``
     - Random scenarios (seeds 101 and 102) whose first carrier is an even one, paired where
       admission allows, with a drawn split of the power between the branches

Resets
------

Each reset is tested alone in mid-traffic, and the first cycle after it is exercised with an
access or a beat.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Reset
     - Tests
   * - Block reset, register access and beat in the first cycle after it
     - ``top_reset``, ``top_reset_traffic``, ``front_ingress``, ``top_pair_regs`` and
       ``back_regs_pair`` (a pair in force at the reset, PAIR_ORDERk read in the first cycle
       after it), ``front_pair_ingress`` (beats out of order after a reset count nothing)
   * - Reset of a unit with work in flight
     - ``controller_reset``, ``verify_reset``, ``back_est_reset``, ``peak_restart``
   * - Carrier restart by a commit or a gateway code write
     - ``front_ingress``, ``search_restart``, ``search_restart_issue``, ``search_realign``,
       ``controller_kill_reconfig``, ``top_random_1`` to ``top_random_4``, ``top_code_in_job``,
       ``top_restart_release_1`` to ``top_restart_release_4``, and for pairs
       ``top_restart_release_5``, ``top_restart_release_pair``, ``front_pair_ingress``,
       ``search_pair_restart``, ``search_pair_restart_issue``,
       ``search_pair_solo_restart_issue``, ``controller_pair_restart``,
       ``top_pair_sweep`` and the four ``top_pair_sweep_*`` tests
   * - Carrier stop by CTRL.ENABLE while a search job runs
     - ``top_stop_in_job``, ``top_restart_release_1`` to ``top_restart_release_5``
   * - Restart of a carrier by CTRL.ENABLE and by a commit at a boundary moved by a frame
       tick, and of a pair by GOLD_CODE and CTRL.ENABLE, at every cycle across the release of
       a search job's candidates
     - ``top_restart_release_enable``, ``top_restart_release_commit``,
       ``top_restart_release_pair``
   * - Block reset between the two W beats of a report burst with its AW waiting, and a write
       response with no burst outstanding in the first cycle after it
     - ``top_reset_burst``
   * - Block reset with more reports waiting than the block holds and the controller stalled
     - ``top_reset_full`` (run alone)

Architecture cases
------------------

The following failing cases were found in the architecture before the RTL was written, and
each fix has a test.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case and fix
     - Tests
   * - With N_MD = 0 a missed CUW word was counted as a missed Cpre word and rejected the
       context. Word R now tests only the CUW and ends in PTI or MDP.
     - ``top_nmd0``, ``controller_nmd0``, ``controller_cuw_md``
   * - The noise estimate collapsed to zero from reset. Censoring uses its own exclusion factor,
       the first word is taken uncensored and the estimate has a floor.
     - ``peak_noise_xi10``, ``peak_noise_xi15``, ``top_noise_only``
   * - An MDP ending took its timing from the CUW word, where Cpre is noise. The estimator now
       uses sums over the words whose Cpre passed.
     - ``top_quarter_mdp``
   * - Back-to-back chips of one carrier lost writes in a read-modify-write of the ring word. The
       open ring word of every carrier is now held in flops.
     - ``front_ingress``, ``front_chain``
   * - Passes of different lane counts collided at the FHT. The sequencer now holds the second
       pass, and an assertion checks the FHT input.
     - ``search_mixed``
   * - A frame tick off the slot boundary broke ownership. Ownership now compares absolute
       positions.
     - ``top_frame_tick``, ``search_realign``
   * - One slow carrier's long job made the fast jobs miss their deadline. Jobs can now be set
       aside between passes, and admission charges the blocking.
     - ``search_review``, ``search_review_aligned``, ``back_regs_admission_model``
   * - Contexts with a backlog reported far too late. Caught-up contexts are served first.
     - ``verify_backlog``, ``verify_lastword``, ``top_late_find``, ``top_latency``
   * - At M = 128 the FHT cannot take six points a cycle. Admission accepts at most 13
       carriers at 5.12 Mcps with M = 128 and N_W 4096, and refuses the 14th.
     - ``back_regs_admission_limit``
   * - 64 endings in one window overran the estimator and the DMA. The estimator takes one
       ending every 8 cycles and the DMA keeps 16 bursts outstanding.
     - ``top_burst64`` (64 terminals, 1 µs write response latency), ``back_est_throughput``,
       ``back_dma_burst``, ``verify_full64``
   * - Multiply, compare and accumulate chains did not fit one 2.35 ns stage.
     - ``make synth`` timing report, not a test
   * - After a level rise the estimate stayed far too low (a carrier enabled before its feed
       carries noise). The estimator restarts from the uncensored mean when more than half
       the statistics are excluded.
     - ``peak_level_rise``, ``peak_exclusion_edge``
   * - A context number was reused while a lane or the estimator still held its old state.
       The number is now freed only after the lane retires it and the estimator takes it.
     - ``verify_reuse``, ``verify_kill_random``, ``verify_kill_random_seed3``,
       ``controller_kill_dup``, ``controller_kill_timeout``, ``controller_kill_reconfig``
   * - One AXI write error among sixteen outstanding bursts lost good reports or exposed a
       stale one. Reports are kept until OKAY and reissued from the failed slot once the error
       is cleared.
     - ``back_dma_error``, ``top_axi_error``
   * - A false CUW crossing made one preamble produce two reports. The tombstone is renewed on
       each suppression, up to R+1 word periods after it was created.
     - ``controller_tomb_renew``, ``controller_tomb_race``
   * - Late detections missed the report deadline when 64 contexts started late. Each lane has
       two accumulators, so a block was sized at 72 lane cycles (measured costs in the
       algorithm specification, "Verification worst case").
     - ``verify_lastword``, ``verify_lastword_smem``, ``verify_full64``, ``top_late_find``
   * - Admission charged one pass of blocking although a whole job can block. It now charges
       the complete jobs that the two-job limit can put ahead, plus one pass, counting only
       carriers with longer word periods.
     - ``back_regs_admission_model``, ``search_review_aligned``, ``model_admission``

Strong-preamble cases
~~~~~~~~~~~~~~~~~~~~~

The review of the strong-preamble change found the cases below. Each row gives the test or run
that covers its fix.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case and fix
     - Tests
   * - Beyond ±1/(2·M·Tc) the peak of a strong terminal falls and its sidelobes do not, so a
       NEARFAR taken from the profile at zero offset let sidelobes through every word. NEARFAR
       is set per carrier from the profile at ±3 kHz, and a combination beyond the field is
       stated as unprotected.
     - ``make mc-sidelobes`` (the profile at 1.28, 2.56 and 5.12 Mcps with offsets up to
       3 kHz, outside CI), the table of recommended NEARFAR values in algorithm.rst, and
       ``make mc-strong-4096-256``, ``mc-strong-4096-512`` and ``mc-strong-2048-128``
   * - A strong terminal just past the window, a dropped job or a frame tick left Tprev at a
       quarter of the peak or at zero, and sidelobes passed every job. The search reference
       also takes the largest Cpre level of the carrier's live contexts.
     - ``model_search_ref`` (Tprev from the previous job, Lmax from a live context, Tprev
       cleared by a restart and by a dropped job), ``model_search_race``, ``peak_near_prev``,
       ``peak_near_live``, ``peak_near_drop``,
       ``top_nearfar_edge`` (strong terminal at the window edge gives one report),
       ``top_nearfar_drop`` (a frame tick drops a job in a strong terminal's preamble), and
       ``make mc-strong-edge`` with delays of 96 to 110 chips and a dropped job
   * - A weak terminal 14 dB below a strong one that missed one word was rejected on its
       latest Cpre statistic, which lost the N_MD tolerance. The near-far check compares Cpre
       levels, which a missed word leaves unchanged.
     - ``model_cuw_rule`` (a missed word keeps the level), ``model_nearfar_block`` (a context
       that misses a word is judged on its level), ``controller_nearfar_miss``,
       ``top_nearfar_weak`` (the weak terminal misses a word and still ends in PTI with its
       report)
   * - One global NEARFAR, written live, could not serve carriers of different N_W and M. NEARFAR
       is a CFG3 field of each carrier, shadowed and committed like XI_VER.
     - ``model_nearfar_rules`` (the CFG3 field), ``back_regs_nearfar`` (shadow and commit of
       the field), ``top_nearfar_carriers`` (two carriers at different NEARFAR)
   * - A sidelobe context at lower h than a strong terminal of the same job decided its first
       word before the strong context had completed one, and ended in PTI or MDP with a report.
       A PTI or MDP ending first compares the context with its neighbours and ends near-far
       when it lies below one of them.
     - ``model_nearfar_ending``, and ``make mc-strong-4096-512`` and ``mc-strong-2048-128``

The top-level tests of the rules are listed below. Each compares every report and counter with
the model, reads back CFG3 with the committed NEARFAR, and requires exactly one report of each
placed terminal and no other report on its carriers.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Scenario and checks
   * - ``top_nearfar_strong``
     - A terminal at 0 dB and one at -1 dB, each alone on a carrier at the operating point with
       the recommended NEARFAR. Each ends in PTI at its CUW (slot 1, PW + MD = 8), and every
       model context of the carrier that belongs to no terminal ends as a reject by its first
       word end.
   * - ``top_nearfar_edge``
     - Two carriers with a 0 dB terminal, one starting at half-chip 192 (one past the window)
       and one with its peak at hypothesis 191. Each report names slot 1 and ends in PTI at its
       CUW.
   * - ``top_nearfar_drop``
     - A 0 dB terminal at h 100 of slot 1 (WINDOW_OFFSET N_W - 1240). A frame tick 1,200 chips
       into slot 3, after the job of slot 2 has completed, moves slot 0 to 40 chips before
       slot 4, so the job of slot 3 is dropped
       (DROPPED_HYPS at least 192) and the model's next job has Tprev 0 and the context's level
       as Lmax. The terminal lies at h 180 of the new window. It ends in PTI with PW + MD = 8,
       and every model context of no terminal ends as a reject by its first word end.
   * - ``top_nearfar_weak``
     - A terminal at -6 dB and one 14 dB below it, 121 half-chips later, with word 5 of the weak
       one blanked, at NEARFAR 51. The weak one misses that word (MD at least 1) and still ends
       in PTI at its CUW, and the strong one ends in PTI.
   * - ``top_nearfar_carriers``
     - A 0 dB terminal on an N_W 4096, M 256 carrier and one on an N_W 2048, M 128 carrier,
       each at its own recommended NEARFAR. Both end in PTI.
   * - ``top_nearfar_cuw``
     - Four carriers of N_W 1024 and M 512 (two-segment words, R 6) with a 0 dB terminal each.
       Each ends in PTI at its real CUW (slot + PW + MD = R + 1), never on an ordinary word.

The rules themselves are covered as follows. ``model_nearfar_rules`` checks the scaled values,
the search threshold in fixed and floating point, Tjob and the near-far check at 192 and 193
half-chips in both directions, across the wrap and with a first-word context.
``model_nearfar_block`` runs the check at a word end in the block model: two contexts end in one
word end, 193 half-chips either side stays, a level equal to the scaled value stays, and the
duplicate reason wins over near-far. ``model_nearfar_ending`` turns a PTI ending below a
first-word context and an MDP ending below a context with a completed word into near-far
rejects (REJECTS, no report, no tombstone), keeps both endings at a level equal to the near-far
value and with NEARFAR 0, and checks that the comparison ends neither neighbour, not even one
below the ending context's own near-far value. ``model_cuw_rule`` and ``controller_cuw_cpre``
check that an ordinary word whose CUW statistic passes Th_CUW, but is not above its Cpre
statistic, gives no PTI.
``model_nearfar_off`` runs a strong and a weak terminal 90 half-chips apart with NEARFAR 0, where
Th_search equals Th_Cpre and both terminals end in PTI as before the change, and with NEARFAR
0x400, where the weak one ends near-far. The ``controller_nearfar_*`` tests check the
controller's check, its reason and its precedence against the testbench's own model of the
rules. ``controller_nearfar_ending`` checks the comparison that comes before a PTI or MDP
ending. A PTI word is turned into a near-far reject by a context in its first word and by one
that has passed two words, and an MDP word by a context in its first word. A level equal to the
near-far value still ends in PTI, and so does the weak context with NEARFAR 0. A weaker
context in reach of the turned one is left live and ends in PTI, and a level lowered by the word
one cycle ahead is the one compared. ``top_nearfar_cuw`` runs the CUW rule on four carriers of N_W 1024
and M 512. The expected values of the model tests are worked out by hand or recomputed in the
test from the job and word records.

Dual-polarization cases
~~~~~~~~~~~~~~~~~~~~~~~

The review of the dual-polarization change found the cases below (doc/design_review.rst). Each
row gives the tests that cover its fix.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Case and fix
     - Tests
   * - A caught-up paired context fell into the oldest-first class and late paired contexts
       held every lane. Readiness is counted a branch, and the lane that finishes a primary
       block takes the secondary block of the same period next.
     - ``verify_pair_lastword``, ``verify_pair_lag1024``, ``top_pair_running_reject``
   * - A restart off a primary beat let the secondary start a sample early or late. Every
       restart of a pair takes effect after the primary's restart beat and the secondary's next
       beat, and the ingress checks equal sample counts.
     - ``model_pair_restart_align``, ``model_pair_sample_order``, ``front_pair_ingress``,
       ``back_regs_pair``, ``top_pair_sweep``, ``top_pair_sweep_boundary``,
       ``top_pair_sweep_commit``, ``top_pair_sweep_enable``, ``top_pair_sweep_code``
   * - A pending disabling commit of the secondary broke a pair formed after it. A pairing
       commit is refused while the secondary has a commit pending, and the secondary's commits
       while the pair is pending or in force.
     - ``model_pair_commit_refusal``, ``back_regs_pair`` (both orders of the two boundaries),
       ``top_pair_pending``
   * - Eight pairs reached weight 64 on 32 rows and displacement never acted. Every candidate
       is allocated by live weight, displacing lowest-numbered first until it fits.
     - ``model_weight_alloc``, ``model_weight_displace``, ``controller_weight_displace``, the
       ``weight`` tasks of ``make formal``
   * - Eight paired contexts found in their last Cpre word reported far too late. The late-find
       limit of pairs is measured at unit level and at the top level.
     - ``verify_pair_lastword``, ``top_pair_late_find``

Coverage
--------

Every test area is built once, with assertions on, with ``--coverage-line
--coverage-user`` and with the cover-point files of ``dv/cov``, and each test
run writes its own data file to ``build/cov/data/<test>.dat``. ``make test``
and ``make coverage`` read the same runs, so in ``make ci`` every test runs
once. ``make coverage`` merges the data of the tests it scores with
``verilator_coverage`` and scores every file of ``rtl/nd_rach.f`` with
``dv/cov/cov_report.py``. Run alone, it runs those tests first, for the areas
in ``COV_AREAS`` (every area by default).

A line counts as covered when the narrowest coverage point that spans it was hit. A branch is
every decision outcome that Verilator records (the taken and not-taken arms of an ``if``, a
case item and the two arms of a conditional operator). The target is 90% of the lines and 90%
of the branches over all RTL files, and every one of the 51 cover points below must be hit.
Packages with no statements are listed but not scored.

Exclusions are kept in ``dv/cov/exclusions.txt``, one a line with its reason. The report fails
on a line it cannot parse, an RTL file with no data, a test that fails or writes no data, a
cover point that was not hit, or a total below the target.

The ingress and search-scheduler cover-point files also carry concurrent assertions, which
every test run checks with the RTL's own assertions.

.. list-table:: Assertions in the cover-point files
   :header-rows: 1
   :widths: 30 20 50

   * - Assertion
     - Module
     - Fails when
   * - ``a_no_drop_after_moved``
     - ``nd_ingress``
     - A frame tick raises a realignment drop for a carrier after a moved tick and before that
       tick's slot 0 has started or the carrier has restarted.
   * - ``a_realign_amount``
     - ``nd_sched_search``
     - A carrier's DROPPED_HYPS count, less the hypotheses of expired jobs and of slot starts
       with no free entry, rises by anything other than 0 or 192 in one cycle.
   * - ``a_realign_count_dropped``
     - ``nd_sched_search``
     - That count rises by 192 without a realignment drop removing a valid job that is not ready,
       in the same cycle or the one before.
   * - ``a_realign_drop_counted``
     - ``nd_sched_search``
     - A realignment drop removes such a job and the count does not rise by 192 in that cycle
       or the next. A restart of the carrier or of its secondary in the cycle of the drop is
       left out, because it clears jobs as well.

The results are written to ``build/cov/summary.txt``, the merged data to
``build/cov/merged.dat`` and ``build/cov/merged.info`` (lcov format), and annotated sources to
``build/cov/annotate/``.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 20 50

   * - Cover point
     - Module
     - Hit when
   * - ``c_ingress_overflow``
     - ``nd_ingress``
     - An overflow is counted.
   * - ``c_ingress_discard``
     - ``nd_ingress``
     - A beat is discarded.
   * - ``c_ingress_beat_after_reset``
     - ``nd_ingress``
     - A beat is offered in the first cycle after reset.
   * - ``c_ingress_pair_order``
     - ``nd_ingress``
     - A beat of a pair fails an order check.
   * - ``c_ingress_tick_moved_idle``
     - ``nd_ingress``
     - A frame tick moves the slot timing of a carrier whose slot 0 from an earlier moved tick
       has not started, so no slot is in progress.
   * - ``c_ingress_tick_aligned_in_slot``
     - ``nd_ingress``
     - A frame tick whose slot 0 starts where the next slot would have started arrives while a
       slot is in progress.
   * - ``c_ingress_tick_moved_after_aligned``
     - ``nd_ingress``
     - A frame tick moves the slot timing after an aligned tick, before the next slot start.
   * - ``c_search_drop_hyp``
     - ``nd_scheduler``
     - Search hypotheses are dropped.
   * - ``c_search_job_abort``
     - ``nd_scheduler``
     - A search job is aborted.
   * - ``c_search_job_end``
     - ``nd_scheduler``
     - A search job ends.
   * - ``c_search_pair_pass``
     - ``nd_scheduler``
     - The secondary's pass of a pass pair is issued.
   * - ``c_search_realign_no_job``
     - ``nd_sched_search``
     - A realignment drop finds no job of the slot in progress that is valid and not ready.
   * - ``c_search_realign_drop_job``
     - ``nd_sched_search``
     - A realignment drop removes the job of the slot in progress.
   * - ``c_search_restart_pass_held``
     - ``nd_sched_search``
     - A pass that the correlator would take is held in the cycle in which its carrier's
       restart, or a restart of the other branch of its pair, clears the job table.
   * - ``c_search_expire_pass_held``
     - ``nd_sched_search``
     - A pass that the correlator would take is held in the cycle in which the sweep finds
       its job past the deadline.
   * - ``c_search_lead_pass_held``
     - ``nd_sched_search``
     - A pass pair that the correlator would take is held in the cycle in which the sweep
       finds its pair's job at the lead, before the deadline.
   * - ``c_noise_word``
     - ``nd_noise``
     - A job end updates a valid estimate from the censored mean.
   * - ``c_noise_restart_excluded``
     - ``nd_noise``
     - More than half the statistics of a job are excluded, so the estimate restarts from the
       uncensored mean.
   * - ``c_peak_candidate``
     - ``nd_peak``
     - A candidate is sent to the controller.
   * - ``c_peak_owned``
     - ``nd_peak``
     - A candidate is suppressed by a live context or a tombstone.
   * - ``c_peak_drop_cand``
     - ``nd_peak``
     - A candidate beyond the eight of a carrier is dropped.
   * - ``c_peak_cand_cancelled``
     - ``nd_peak``
     - A candidate is due in the cycle its job is cancelled by a restart, and is not loaded.
   * - ``c_peak_drop_cancelled``
     - ``nd_peak``
     - A drop event is due in the cycle its job is cancelled by a restart, and is not loaded.
   * - ``c_verify_word``
     - ``nd_verify``
     - A word statistic is delivered.
   * - ``c_verify_retired``
     - ``nd_verify``
     - A killed context is retired by the lanes.
   * - ``c_verify_drop_hyp``
     - ``nd_verify``
     - A block is dropped because its samples were overwritten.
   * - ``c_verify_chain``
     - ``nd_verify``
     - A lane takes the secondary block of a paired context after its primary block, without
       a new pick.
   * - ``c_verify_chain_drop``
     - ``nd_verify``
     - A lane that finished a primary block falls free, because the secondary block is not
       ready or the context has ended.
   * - ``c_verify_pair_backlog``
     - ``nd_verify``
     - A paired context is picked in the oldest-first class.
   * - ``c_verify_pair_caught_up``
     - ``nd_verify``
     - A paired context is picked in the round-robin class.
   * - ``c_verify_secondary_first``
     - ``nd_verify``
     - The segment-end stage takes the secondary's segment 0 of a paired word.
   * - ``c_verify_pair_word``
     - ``nd_verify``
     - A paired word ends on a segment end of the secondary.
   * - ``c_ctrl_pti``, ``c_ctrl_mdp``, ``c_ctrl_reject``
     - ``nd_controller``
     - A context ends in PTI, MDP or reject.
   * - ``c_ctrl_running``
     - ``nd_controller``
     - A context ends as a running reject.
   * - ``c_ctrl_all_busy``
     - ``nd_controller``
     - A candidate is dropped because every context is busy.
   * - ``c_ctrl_kill``
     - ``nd_controller``
     - A context is killed.
   * - ``c_ctrl_ending_stall``
     - ``nd_controller``
     - An ending waits for the estimator.
   * - ``c_ctrl_paired_commit``
     - ``nd_controller``
     - A paired context is allocated.
   * - ``c_ctrl_displace_paired``
     - ``nd_controller``
     - A paired context is displaced.
   * - ``c_ctrl_displace_two``
     - ``nd_controller``
     - Two contexts are displaced together.
   * - ``c_ctrl_weight_full``
     - ``nd_controller``
     - The live weight is at its limit.
   * - ``c_tomb_renew``
     - ``nd_ctrl_tombs``
     - A tombstone is renewed by a suppression.
   * - ``c_dma_outstanding_full``
     - ``nd_report_dma``
     - Sixteen bursts are outstanding.
   * - ``c_dma_error``
     - ``nd_report_dma``
     - A write response other than OKAY arrives.
   * - ``c_dma_resume``
     - ``nd_report_dma``
     - The DMA resumes after the error is cleared.
   * - ``c_dma_aw_stall``, ``c_dma_w_stall``
     - ``nd_report_dma``
     - AWVALID or WVALID is held while its ready is low.
   * - ``c_admit_accept``, ``c_admit_refuse``
     - ``nd_admission``
     - A configuration is admitted or refused.

Formal proofs
-------------

``make formal`` runs every task of every ``.sby`` file under ``formal/`` in
``build/formal/<folder>/`` and prints each task's result with its depth. A bounded (BMC) task
states the depth it reached. The target fails on any result other than PASS, including a
time-out (``FORMAL_TIMEOUT``, 1,800 s by default).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Task
     - Mode
     - Property
   * - ``own_bmc``
     - BMC, depth 20
     - No two contexts or tombstones own one position, every context ends once and is freed
       once, a displaced context was displaceable and had no word end in flight, and the kill,
       retire and estimator handshakes hold. The harness has 4 contexts
       and 4 tombstones.
   * - ``own_prove``
     - k-induction, depth 8
     - The same properties, unbounded.
   * - ``weight_bmc``
     - BMC, depth 20
     - The live weight never exceeds its limit (``a_weight_limit``). The harness is the whole
       controller with 4 contexts and 4 tombstones, the limit scaled to the contexts (64 x 4 /
       64 = 4), and one configuration for the even carriers and one for the odd, so that single
       and paired candidates meet.
   * - ``weight_prove``
     - k-induction, depth 8
     - The same property, unbounded.
   * - ``bound_bmc``
     - BMC, depth 40
     - The timeout ends every context within its bound and never early. The harness has 4
       contexts with bounds of 20 to 68 cycles.
   * - ``bound_prove``
     - k-induction, depth 12
     - The same bound, unbounded.
   * - ``release_bmc``
     - BMC, depth 40
     - The peak ranking loads no candidate in the cycle after its job's release is cancelled
       and none of a job cancelled at or before the load, a cancelled release is back in idle
       and reported done in the next cycle, and a presented candidate holds until it is taken.
       The harness is nd_peak_rank with 2 candidates and 2 lanes beside a model of the two job
       states of nd_peak, with the job starts, kills and drain ends free. The assumptions on
       the job timing are listed in ``formal/peak/fm_rank.sv``.
   * - ``release_prove``
     - k-induction, depth 10
     - The same properties, unbounded.

Results
-------

The coverage run below built all seven RTL test areas with coverage and ran the 99 registered
tests that exercise RTL (every test except ``top_harness`` and the model tests). Every test
passed and the target was met.

.. list-table:: Coverage of the RTL
   :header-rows: 1
   :widths: 40 30 30

   * - Scope
     - Lines
     - Branches
   * - All RTL files
     - 3,802 of 3,838 (99.1%)
     - 1,335 of 1,367 (97.7%)
   * - ``rtl/peak/nd_peak_rank.sv``
     - 112 of 122 (91.8%)
     - 41 of 47 (87.2%)

Every other file is at or above 90% for both. Every one of the 28 cover points was hit, the
least often ``c_noise_restart_excluded`` (twice) and ``c_dma_resume`` (three times). The
lines that no test reaches include the release-drop path of ``nd_peak_rank``, the saturation
of ``nd_dpdi`` and one branch of the job start in ``nd_sched_search``.

This coverage run predates paired carriers. The README gives the coverage of the block that
pairs carriers from the last ``make ci``, which had 41 cover points, before the frame-tick and
realignment points were added.

``make formal`` at 44a42b5, in ``make ci``, gave the results below.

.. list-table:: Formal results
   :header-rows: 1
   :widths: 30 20 50

   * - Task
     - Result
     - Depth
   * - ``own_bmc``
     - PASS
     - 20 steps
   * - ``own_prove``
     - PASS
     - Unbounded, induction length 8
   * - ``weight_bmc``
     - PASS
     - 20 steps
   * - ``weight_prove``
     - PASS
     - Unbounded, induction length 8
   * - ``bound_bmc``
     - PASS
     - 40 steps
   * - ``bound_prove``
     - PASS
     - Unbounded, induction length 12
   * - ``release_bmc``
     - PASS
     - 40 steps
   * - ``release_prove``
     - PASS
     - Unbounded, induction length 10

``make run-top_churn`` gave the figures below (seed 1, 5,805,918 cycles, 4 minutes of CPU). Every
word period the block's REJECTS and DROPPED_CANDS equalled the model's, and so did every carrier's
DETECTS, MDPS, REJECTS and DROPPED_CANDS at the end.

.. list-table:: Displacement under churn (make run-top_churn)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Result
   * - Live contexts in the model at the end of word periods 4 to 14
     - 62 to 64 (64 in nine of them)
   * - Candidates, block and model
     - 875
   * - REJECTS, sum over the carriers, block and model
     - 774
   * - Displaced, missed, duplicate and timed-out contexts, and contexts ended by the stop
       (model)
     - 693, 16, 1, 0 and 64
   * - DROPPED_CANDS, block and model
     - 97
   * - DROPPED_HYPS, OVERFLOWS and REPORT_DROPS
     - 0
   * - Reports of the four preambles, worst and mean latency
     - 4, 628 cycles (1.48 µs) and 576 cycles
   * - Preamble after the stop
     - reported

``top_renew_evict_long`` was run with four shifts of the replacement. The search of carrier 0
slot 6 starts at chip 28,768 of carrier 0 and ends, in the model, at chip 28,966. The later word
of the late carrier must be given a context in every run.

.. list-table:: Tombstone replaced during a search job (make run-top_renew_evict_long)
   :header-rows: 1
   :widths: 22 26 30 22

   * - TOP_ARGS
     - Replacement, near carrier 0 chip
     - Old tombstone met by the search
     - Later word given a context
   * - ``+evict_shift=-60``
     - 28,771
     - no (carrier 0 REJECTS 1)
     - yes
   * - ``+evict_shift=0``
     - 28,831
     - yes
     - yes
   * - ``+evict_shift=40``
     - 28,873
     - yes
     - yes
   * - ``+evict_shift=250``
     - 29,084
     - yes
     - yes

Before the peak manager dropped a mark at the placement of a new tombstone in its entry, the runs
at shifts 0 and 40 failed (REJECTS 0 against 1), because the new tombstone was renewed at the
release. Every shift passes with the change. In ``top_renew_evict`` the search job ends too soon
after the replacement for an extra renewal to reach the later word, so it passed before the change
too.

The four tests below were run on seed 1 at commit 65d158a, the specification of chip-matched
correlation on the block before it, and on the block with the model (6951211), search
(f782e09), verification (9046a12), controller (edf4052) and peak manager (69efb50) changes
merged. ``top_slow_long`` ran before the peak manager change, which touches only renewal. The
run times are from the shared 8-core machine while other builds and layouts ran.

.. list-table:: Tests left out of make test
   :header-rows: 1
   :widths: 20 12 10 34 24

   * - Test
     - Cycles
     - Run time
     - At 65d158a
     - With the changes
   * - ``top_renew_scan``
     - 2,986,201
     - 856 s
     - Failed. The late carrier's preamble in slot 4 was not reported (DETECTS 1, model 2),
       because the new tombstone was renewed.
     - Passed
   * - ``top_renew_scan_pass1``
     - 2,986,201
     - 855 s
     - Failed, as above.
     - Passed
   * - ``top_sidelobe_write``
     - 4,988,199
     - 522 s
     - Failed against the model of that commit, which kept the weak context and predicted its
       report from slot 1 with PW 4. The block ended it as a duplicate and reported it from slot
       2 with PW 3, as the specification now says.
     - Passed
   * - ``top_slow_long``
     - 8,600,328
     - 1,893 s
     - Not run
     - Passed

With the hit at hypothesis 47 instead of 45, the replacement in ``top_renew_scan`` came 6,200
cycles after the job was ready and still before the scan read the hit (carrier 0 got a context),
so hypothesis 45 is used.

Not yet covered
---------------

* The RTL of paired carriers is synthesized whole and laid out unit by unit, but six of its
  units have not been run at gate level (doc/known_issues.rst).
* ``verify_pair_lag1024`` creates its late paired contexts 1,128 chips after the first chip of
  word 1, 30 chips short of the latest lag of a pair (1,158 chips at N_W 1024 and 5.12 Mcps).
* Total SRAM against the 2.5 Mbit limit is taken from synthesis, not from a test.
