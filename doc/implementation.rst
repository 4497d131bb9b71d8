Implementation
==============

Noddy-RACH is built on ASAP7 with the OpenROAD flow scripts, from one
configuration (syn/config.mk) and one constraint file (syn/constraints.sdc) for
the whole block and for each unit. The clock is 2350 ps (425 MHz). Setup and
hold are checked at the slow corner (WC) and the fast corner (BC). The flow
must be installed in ``$FLOW_HOME``.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - Clock period
     - 2350 ps
     - 425 MHz target
   * - Clock uncertainty
     - 50 ps
     - Setup and hold
   * - Input and output delay, max
     - 940 ps (40 % of the period)
     - Logic of the neighbouring unit
   * - Input delay, min
     - 141 ps (6 % of the period)
     - Clock insertion delay of the launching flop plus clock-to-Q
   * - Output delay, min
     - -94 ps (-4 % of the period)
     - Clock insertion delay of the capturing flop

The minimum delays model a port that faces a flop of another unit on the same
clock tree. The unit trees measured about 100 ps of insertion delay at the fast
corner. With a 30 ps minimum input delay the flow had to repair up to 180 ps of hold
on the inputs of nd_estimator and nd_noise, and both layouts stopped at the
hold buffer limit.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesis of nd_rach_top and a slow-corner timing report
   * - ``scripts/orfs.sh synth <unit>``
     - Synthesis and timing of one unit
   * - ``make pnr``
     - Layout of every unit in turn through routing, then timing at both corners. A unit
       passes with no router violation, no unrouted net and no negative slack
   * - ``scripts/orfs.sh pnr <unit>``
     - Layout of one unit
   * - ``scripts/gate_sim.sh nd_regs``
     - Gate-level reset test of the synthesized nd_regs in Icarus

Results go to build/synth/<top>/ and build/pnr/<top>/, and the flow log of a
run is flow.log in that folder. Set ``ND_SRC`` to synthesize a copy of the
repository instead of the working tree, and ``NUM_CORES`` to limit the flow
(the default is 4). Before placement the reset net is not buffered, so the
synthesis timing report leaves out paths from ``i_rst_n`` and times data pins
only.

Memories
--------

The flow refuses an unmapped memory of more than 4,096 bits. With
``ND_ASAP7_MACROS`` defined, the RAM wrappers tile every memory of 4,096 bits
or more onto the ASAP7 macros: nd_ram_sp onto fakeram7_64x256 or
fakeram7_256x256 in row banks of up to 256 rows, and nd_ram_1r1w onto
fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64 in row banks of up
to 128 rows. Without the define the wrappers are the behavioural arrays that
the tests use. ``make run-front_ram_macros`` checks every tiling against the
behavioural model and counts its macros.

.. list-table::
   :header-rows: 1

   * - Memory
     - Rows x bits
     - Macros
   * - Sample rings (33 banks)
     - 256 x 256 each
     - 33 fakeram7_256x256
   * - DPDI state (two banks)
     - 96 x 323 each
     - 12 fakeregfile_128x64
   * - Verification segment-end state and run state
     - 64 x 498 and 64 x 228
     - 3 fakeram7_64x256
   * - Controller dynamic and static state
     - 64 x 266 and 64 x 69
     - 7 fakeregfile_64x64
   * - Report memories of nd_report_dma (two)
     - 32 x 128 each
     - 6 fakeregfile_32x46

The macros hold 2,347,648 bits, against the 2.5 Mbit limit. The first
whole-block synthesis below was run before this mapping, with the unmapped
memories mocked.

Synthesis
---------

Figures come from a copy of the repository taken at 11:27 UTC
(build/synth/snapshot-1127), synthesized with ``scripts/orfs.sh synth <top>``
and timed at WC on the synthesized netlist (timing.txt in the run folder).
Slack is for register inputs and outputs, with the reset path left out. The
whole block was run as ``SYNTH_MOCK_LARGE_MEMORIES=1 SYNTH_MEMORY_MAX_BITS=7000
make synth``, which shrinks the four unmapped wrapper memories over 7,000 bits
to one row and keeps the smaller arrays as flops. Its area contains the 33
fakeram7_256x256 macros (90,800 um2) and leaves out the four mocked memories.
Without these two settings the flow refuses the block at its memory check.

.. list-table::
   :header-rows: 1

   * - Top
     - Cells
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - nd_regs
     - 49,563
     - 6,573
     - 437.3
     - 0
   * - nd_report_dma
     - 49,056
     - 6,599
     - -443.5
     - 2 (TNS -620.9 ps)
   * - nd_noise
     - 26,449
     - 3,889
     - 168.2
     - 0
   * - nd_estimator
     - 10,305
     - 1,383
     - 85.1
     - 0
   * - nd_rach_top
     - 801,633
     - 196,762
     - -526.9
     - 10,089 (TNS -2,191,873 ps)

The worst path of each unit in the whole-block run is given below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack (ps)
     - Failing endpoints
     - Worst path
   * - nd_verify
     - -526.9
     - 3,546
     - ``u_dispatch.left_r`` to ``u_dispatch.next_chip_r``
   * - nd_scheduler
     - -429.1
     - 4,414
     - ``u_search.cmd_index_r`` to ``u_search.drop_r``
   * - nd_controller
     - -157.9
     - 2,093
     - ``u_tombs.scan2_idx_r`` to ``u_tombs.valid_r``
   * - nd_fht_dpdi
     - -83.4
     - 3
     - ``u_dpdi.lo_r`` to ``u_dpdi.o_stat``
   * - nd_sample_mem
     - -8.6
     - 33
     - ``u_verify.u_fetch.rr_r`` to the macro inputs of every bank
   * - nd_estimator
     - 208.3
     - 0
     - ``u_cordic_second.iter_r`` to ``u_cordic_second.o_y``
   * - nd_noise
     - 140.7
     - 0
     - ``job_carrier_r`` to ``lim_prod_r``
   * - nd_regs
     - 425.2
     - 0
     - ``i_apb_pwdata`` to ``o_apb_pready``
   * - nd_peak
     - 409.2
     - 0
     - to ``u_rules.s2_lo_wins_r``
   * - nd_ingress
     - 459.9
     - 0
     - ``product_stage_r`` to ``level_stage_r``
   * - nd_report_dma
     - 930.7
     - 0
     - ``ring_wr_r`` to ``ring_wr_r``
   * - nd_search
     - 1196.1
     - 0
     - to ``g_lane[3].u_lane.acc_r``
   * - nd_codegen
     - 1683.9
     - 0
     - ``build_state_r`` to ``o_table``

The failing path of nd_report_dma as its own top runs from the coalescing threshold
(``i_glb.coal_count``) to ``o_status.irq_count``, through the unread count and
its comparison, with no register between the ports. Inside the block the
same logic has +930.7 ps, because the ports then face registers instead of 40 %
of the period on each side.

Every stage must hold one multiply, or one add or compare wider than 16 bits.
The coarse netlist of the snapshot (Yosys after ``proc``, ``opt`` and
``wreduce``) was searched for register-to-register paths through two such
operators. A comparison with zero is the sign bit of a subtraction and was not
counted. The paths found are listed below. No path holds a multiply followed
by a wide add.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Operators
   * - nd_fht_dpdi
     - ``u_dpdi.hi_r`` to ``o_stat.t``
     - Three-input 33-bit add in nd_dpdi (``hi + lo/4 + lo/8``), then saturation
   * - nd_verify
     - ``i_ctx_init.base_chip`` to ``run_min_r`` and ``carry_min_r``
     - 32-bit subtract (``init_pin``) then 32-bit compare in nd_vdispatch
   * - nd_verify
     - ``d3_word_dist_r`` to ``d4_drop_r``
     - 32-bit add of the drop margin, then 32-bit compare in nd_vdispatch

The search found paths only through operators wider than 16 bits, so a chain
of narrower adds in one stage is not in this list.

Timing fixes
------------

The failing paths of the first whole-block run were fixed in the RTL and each
unit was synthesized again on its own (``scripts/orfs.sh synth <unit>`` with
mocked memories over 7,000 bits, slow corner, 2,350 ps). The whole block has
not been synthesized again since these fixes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Change
     - Worst slack before (ps)
     - Worst slack after (ps)
   * - nd_verify
     - Dispatcher pick registered before the context read, new-context pin
       and drop limit registered a stage earlier
     - -78.9 (1,782 failing)
     - +221.3
   * - nd_scheduler
     - Job updates forwarded instead of chained through table reads, drop
       adds delayed a cycle, 16-bit age adds
     - +5.6
     - +466.3
   * - nd_controller
     - Tombstone scan and renew in three stages, word input registered,
       sidelobe factor registered before its multiply
     - -143.2 (7 failing)
     - +162.5
   * - nd_fht_dpdi
     - Magnitude add split over two stages
     - +445.7
     - +569.0

Layout
------

The whole block is far past 40,000 cells, so ``make pnr`` lays it out unit by
unit, each unit as its own top with the shared configuration and constraints.
The units were taken from the snapshot of the synthesis section. A layout
passes when every net is routed with no router violation and no setup or hold
slack is negative at either corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Routed
     - DRC
     - Setup WC (ps)
     - Hold BC (ps)
   * - nd_estimator
     - 11,805 after layout
     - Yes
     - 0
     - +115.6
     - -4.5 (51 endpoints, TNS -126.0)
   * - nd_noise
     - 26,449 before placement
     - No, stopped in the third detailed-routing pass
     - 5,975, then 528 after the second pass
     - Not timed
     - Not timed

The first nd_estimator layout was routed with no violation and met setup
(+115.6 ps at WC), but 51 outputs missed hold at BC by up to 4.5 ps (TNS
-126 ps), because the last hold repair runs on global-route parasitics. Their
clock arrived after 79 ps, against the 94 ps that the minimum output delay
assumes for the capturing flop. A run
again from clock tree synthesis with a 20 ps hold margin (``HOLD_SLACK_MARGIN``)
stopped at the hold buffer limit with 1,122 endpoints to repair, so the margin
is not in the configuration. The unrouted-net count of syn/route_timing.tcl was
added after this layout and has not been run on it.

nd_regs and nd_report_dma are each about 49,000 cells and were not laid out,
because at about 30,000 cells an hour each needs close to two hours.

Gate-level check
----------------

The synthesized netlists are simulated outside ``make test``. ``make gate``
resets every unit and the whole block from unknown state in Icarus. ``make
gate-back``, ``make gate-front`` and ``make gate-search`` run the netlists of
four units against their own unit testbenches. ``make gate-top`` runs one
top-level test on the netlist of the whole block in Verilator, and ``make
gate-top-mixed`` runs it with the four unit netlists in an RTL top level. A
target synthesizes a missing or out-of-date netlist in build/synth with
scripts/orfs.sh first. Set ``GATE_SYNTH`` to take the netlists from another build folder, for
example one synthesized from a copy with ``ND_SRC``, and ``GATE_TOP_NETLIST``
to name the whole-block netlist.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-<unit>`` runs ``scripts/gate_sim.sh <unit> <netlist>``. The script
writes a testbench from the ports of the netlist (dv/gate/gate_bench.py) and
compiles it in Icarus 13 with the RVT cell models, empty.v and the macro models
of dv/front/models. Every flop and every macro row starts unknown. The
testbench drives every input to 0, holds ``i_rst_n`` low for four cycles and
then runs 16 idle cycles. It fails if no output bit is unknown before the first
edge, and if any output bit is unknown after the fourth reset edge or in any
idle cycle. nd_regs also runs dv/gate/nd_regs_gate_tb.sv, which reads ID in
the first cycle after reset (one wait state, 0x4E445241) and then VERSION.

The payload of a record may stay unknown while the record's valid bit is 0.
dv/gate/excused.txt lists each such field with its valid bit and the reason.
No valid, ready, state, enable, interrupt or count output is excused, and an
excused field must be known in any cycle in which its valid bit is 1. The
excused fields are the data of handshaked records (reports, ring words, read
data, AXI address and write data, statistics, candidates, word statistics,
endings and context starts), the carrier field of the counter events, the
carrier, signature and position of the ownership entries, and the
segment-start table until ``o_table_ready``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Output bits
     - Excused while valid is 0
     - Result
   * - nd_ingress
     - 49,567
     - 1,407
     - 330
     - Passed
   * - nd_sample_mem
     - 19,007
     - 268
     - 256
     - Passed
   * - nd_codegen
     - 4,545
     - 1,249
     - 1,248
     - Passed
   * - nd_search
     - 133,656
     - 122
     - 14
     - Passed
   * - nd_fht_dpdi
     - 29,518
     - 142
     - 140
     - Passed
   * - nd_noise
     - 26,449
     - 1,554
     - 1
     - Passed
   * - nd_peak
     - 74,533
     - 131
     - 116
     - Passed
   * - nd_verify
     - 137,399
     - 903
     - 349
     - Passed
   * - nd_controller
     - 132,153
     - 3,263
     - 3,088
     - Passed
   * - nd_estimator
     - 10,375
     - 258
     - 256
     - Passed
   * - nd_scheduler
     - 72,611
     - 741
     - 31
     - Passed
   * - nd_report_dma
     - 2,574
     - 267
     - 168
     - Passed
   * - nd_regs
     - 49,122
     - 1,375
     - 0
     - Passed, with the ID and VERSION reads
   * - nd_rach_top
     - 718,554
     - 249
     - 168
     - Passed

The unit netlists were synthesized with ``scripts/orfs.sh synth <unit>`` from
commit 3cf0fdc and the whole block with ``make synth`` from commit e6b3565,
whose RTL is the same. The 13 unit checks take about 4 minutes together, and
the whole-block check takes 6 minutes 19 seconds and 7.1 GB in Icarus.

Only the slot bit of the quiet mark of nd_noise (``o_job_quiet``) is unknown
after reset while its valid bit is 0. It is shifted in from a pipeline without
reset and is known from the fourth cycle after reset. Every other excused field
is unknown from power-up until its record is first loaded.

The testbench was checked once against a netlist that must fail. A copy of
nd_estimator with the reset of its report valid flop removed was synthesized
and run. The check failed, with ``o_report_valid`` unknown in reset and in every
idle cycle, and with ``o_report`` no longer excused.

Inputs are held at 0 during and after reset. A reset with unknown inputs was
not run. Icarus prints "ifnone with an edge-sensitive path is not supported"
for the flop models. Timing is not simulated, so the message does not affect
the result.

Unit testbenches on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbenches of four units connect to a netlist as they are, because every
port of these units is a packed vector or struct. Each target builds the
testbench in Verilator with the unit's netlist in place of its RTL, the same
cell and macro models as ``make gate-top``, the other modules of the testbench
in RTL, and random initial state (``+verilator+rand+reset+2``). Verilator
simulates two states, so these runs check function, and unknown values are
left to the reset check above.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Tests
     - Result
   * - ``make gate-back``
     - nd_estimator, nd_report_dma
     - back_est_cordic, back_est_throughput, back_est_reset, back_dma_burst,
       back_dma_backpressure, back_dma_drop, back_dma_error, back_dma_coalesce,
       back_dma_disable
     - 9 of 9 passed
   * - ``make gate-front``
     - nd_sample_mem
     - front_smem, front_chain
     - 2 of 2 passed
   * - ``make gate-search``
     - nd_fht_dpdi
     - search_m256, search_restart
     - 2 of 2 passed

The testbenches of the other units were not run on netlists. Their ports carry
unpacked arrays, which the netlist flattens into vectors, so they do not
connect without an adapter module.

Top-level test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` builds the top-level harness of dv/top against the netlist
of the whole block in Verilator and runs top_single, the shortest test that
carries a preamble from the sample port to a report that is compared with the
model (``GATE_TOP_TEST`` names another test). The build takes the RVT cell
models without the sequential file, the macro models, ``--x-initial unique``
and ``+verilator+rand+reset+2``. The platform model of DFFHQx4, the one flop
that synthesis uses, is a UDP table, which Verilator does not take, so
dv/gate/asap7_flops.sv models it.

The build was started on the 718,554-cell netlist and stopped after 37 minutes,
still in Verilator's conversion before any C++ was written, with 6.6 GB
resident and 18.5 minutes of CPU on a shared machine. The nd_regs netlist
(49,122 cells) builds the same way in 5.4 minutes, 4.3 of them in the C++
compile with two jobs, and then runs 17,500 cycles a second. Scaled to the
whole block, the C++ compile alone would take about an hour, which did not fit
in the time left, so top_single has not run on the whole-block netlist. A
build without inlining (``-fno-inline``) was tried on nd_regs and did not get
through its precompiled header in 15 minutes.

``make gate-top-mixed`` runs the same test on the RTL top level with the unit
netlists of nd_sample_mem, nd_fht_dpdi, nd_estimator and nd_report_dma in place
of their RTL. These are the units whose ports connect to a netlist as they are.
The preamble passes through the sample memory and DPDI netlists, and its
report through the estimator and DMA netlists to the AXI port. The envelope
test was not run on the netlists.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Build
     - Run
     - Result
   * - ``make gate-top-mixed``
     - top_single
     - 5 min 26 s, 1.25 GB
     - 736,876 cycles in 81 s
     - Passed, one report seen and one predicted
   * - ``make gate-top-mixed GATE_TOP_TEST=<test>``
     - The other 18 quick top-level tests of ``make test``
     - Same build
     - 1 s to 165 s each
     - 18 of 18 passed
   * - ``make gate-top``
     - top_single
     - Stopped after 37 min in conversion, 6.6 GB
     - Not run
     - Not run

Not run
-------

* Layout of the whole block, and of nd_regs, nd_report_dma, nd_codegen,
  nd_sample_mem, nd_peak, nd_controller, nd_ingress, nd_scheduler,
  nd_fht_dpdi, nd_verify and nd_search.
* Synthesis and timing of the four mocked memories, which need the macro
  tiling above.
* A top-level test on the synthesized netlist. The gate-level check covers
  nd_regs only.
