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
   * - Mutant m22 survives
     - The fault (``i >= 0`` made ``i > 0`` in the round-robin pick of
       nd_vdispatch) skips context 0 when other caught-up contexts are
       eligible. It is not equivalent (eqy finds the difference), and no test
       checks the round-robin order or bounds the wait of a caught-up block.
       ``make mutants`` reports it as a known survivor.
   * - Two mutants waived
     - m23 (the reset value of a peak job's quiet flag, which is cleared at
       every job start before it is read) and m29 (a loop in nd_ingress that
       runs one pass past the last carrier). Both reasons are in
       dv/mutants/mutants.tsv. m17 is proved equivalent by eqy.

Missed targets and checks not yet met
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing at 425 MHz
     - The first synthesis of the whole block (``make synth`` with mocked
       memories, a snapshot taken before the timing fixes) failed setup at the
       slow corner by up to 526.9 ps on 10,089 endpoints, in nd_verify,
       nd_scheduler, nd_controller, nd_fht_dpdi and nd_sample_mem. The second
       attempt fixed these paths unit by unit (implementation.rst gives the
       figures). The whole block has not been synthesized again since.
   * - Layout
     - The block is far past 40,000 cells, so ``make pnr`` lays it out unit
       by unit. Only nd_estimator has been routed: 0 DRC, setup +115.6 ps at
       WC, but hold -4.5 ps on 51 outputs at BC. The other units have not
       been laid out, and no synthesized netlist has run a top-level test.
   * - Gate-level check
     - ``scripts/gate_sim.sh nd_regs`` passes for nd_regs alone. The other
       units and the whole block have not been simulated at gate level.
   * - CI time
     - ``make ci`` runs lint, tests, elaboration, proofs, coverage and
       mutants one after another, which takes longer than the half-hour
       aim.
   * - Operating point of the Monte Carlo study
     - The fixed-point loss is 0.04 dB against the 0.3 dB target (``make
       mc``), but with a false-alarm rate of 1e-3 per statistic the miss rate
       of 1e-2 is reached near Ec/N0 = -18.3 dB, not near -21 dB. At -21 dB
       the miss rate is about 0.3.
   * - Envelope test in CI
     - ``make test-top-long`` runs the envelope test (three word periods of
       16 carriers at 5.12 Mcps, all 64 contexts busy) in about 6 minutes, so
       it is outside the quick set that CI runs.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Description
   * - Tombstone renewal by a quiet job
     - The peak manager sends ownership hits while the statistics stream in.
       A job that later turns out quiet (more than 1,536 excluded statistics)
       has already renewed the tombstones it hit, although the algorithm
       specification says that a quiet job renews none. The renewal only
       lengthens a tombstone. No test covers it.
   * - CORDIC resolution on small sums
     - The CORDIC starts from the accumulated sum without normalization. At a
       magnitude near 1,000 the angle is about 12 LSB off, against 3 LSB at
       3e4 and above.
   * - Reject reason not visible
     - The reason of a reject (missed, timeout, reconfigured, disabled,
       duplicate) is kept inside the controller. REJECTS counts every reason
       together.
   * - Ownership-hit queue
     - The peak manager queues four ownership hits. A longer burst loses a
       tombstone renewal, and an assertion fires.
   * - Candidate release held off
     - If the controller holds its candidate ready low for about one word
       (N_W cycles), the peak manager cuts the release short and counts the
       rest as dropped candidates.
   * - Tombstone replacement
     - Tombstones are replaced in the order they were placed, so a valid
       tombstone can be replaced while a slot freed out of order is empty.
       Expiry is found by a scan, up to 67 cycles after the chip count passes
       it.
   * - Verification block cost under memory load
     - A block costs 57.5 lane cycles on average and at most 72 in the
       64-context runs (``make run-verify_full64``). With ring writes every
       other cycle (``make run-verify_modes``) the maximum was 101 cycles.
   * - Model and races
     - The reference model counts its timeout in chips and does not model
       scheduler drops. Where it flags a carrier as subject to a timing race
       (context exhaustion, for example), the top-level tests compare that
       carrier's counters loosely.
   * - Module size
     - nd_sched_search.sv has grown to about 790 lines after its timing fix,
       past the 600-line split point, and nd_controller.sv is close to it.
   * - DMA status path
     - In nd_report_dma synthesized alone, COAL_COUNT reaches the interrupt
       status through the unread count without a register (-475.6 ps with
       40 % port budgets). Inside the block the same path has slack.
