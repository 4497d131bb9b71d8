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
corner. With a 30 ps minimum input delay the flow had to repair up to 180 ps of
hold on the inputs of nd_estimator and nd_noise, and both layouts stopped at the
hold buffer limit. The only exception in the synthesis timing is the false path
from ``i_rst_n``, because the reset net is not buffered before placement.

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
     - Layout of every unit in turn through routing, then timing at both corners
   * - ``scripts/orfs.sh pnr <unit>``
     - Layout of one unit
   * - ``scripts/gate_sim.sh nd_regs``
     - Gate-level reset test of the synthesized nd_regs in Icarus

Results go to build/synth/<top>/ and build/pnr/<top>/, and the flow log of a
run is flow.log in that folder. Set ``ND_SRC`` to run the flow on the RTL of a
copy of the repository instead of the working tree, and ``NUM_CORES`` to limit
the flow (the default is 4). ``make pnr`` takes the units in the order of
``ND_UNITS`` if it is set, smallest first otherwise, and ends with the number of
units that did not pass.

The synthesis timing report (timing.txt) gives the worst and total negative
slack, then one line per unit with its worst slack, its failing endpoints and
the register at the end of its worst path, then that path. The units are told
apart by the instance name of the endpoint register, which keeps the RTL
hierarchy in the flattened netlist, or by the net on its output where the
instance is numbered. Every endpoint and its slack is listed in endpoints.txt.

A unit layout passes when the router reports no violation, the count of
signal nets without wires in the routed database is zero, and no setup or hold
slack is negative at either corner. A missing figure fails the layout. A
unit of more than 40,000 cells after synthesis (``ND_MAX_CELLS``) is stopped
before floorplanning and counted as not laid out, because the router would need
far more memory and time than one layout can have.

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

The macros hold 2,347,648 bits, against the 2.5 Mbit limit. The whole-block
synthesis below contains exactly these 61 macros and no mocked memory.

Synthesis
---------

The whole block was synthesized with ``make synth`` (``NUM_CORES=4``) at commit
e6b3565, whose RTL is the same as that of 3cf0fdc. Every memory is mapped to
the macros and nothing is mocked. Yosys took 36 minutes and 4.1 GB. Timing is
for the slow corner on the synthesized netlist, with ideal clocks and without
the buffering that placement adds.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Cells
     - 718,554, of which 100,055 are flops
   * - Area
     - 194,934 um2, of which 100,754 um2 are macros
   * - Macros
     - 61 (33 fakeram7_256x256, 3 fakeram7_64x256, 12 fakeregfile_128x64,
       7 fakeregfile_64x64, 6 fakeregfile_32x46)
   * - Worst slack at WC
     - -80.7 ps
   * - Total negative slack at WC
     - -9,461.3 ps
   * - Failing endpoints
     - 165, all at macro address pins of nd_sample_mem

The netlist is flat, so the figures of each unit below were taken from it by
name. The worst slack and failing endpoints come from timing.txt. For the cells
and area, every cell was given the unit of the nearest named register or macro
in its fanout (or, for the few cells that only drive ports, in its fanin). Two
tie cells were left over. This split was made on the netlist outside the flow
and is not repeated by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (ps)
     - Worst path
   * - nd_sample_mem
     - 19,431
     - 282
     - 92,514
     - -80.7
     - ``u_verify.u_fetch.rr_r`` to ``addr_in`` of every bank macro
   * - nd_verify
     - 132,783
     - 15,490
     - 21,096
     - +380.2
     - ``u_dispatch.init_carrier_r`` to ``u_dispatch.u_pin.o_pin``
   * - nd_controller
     - 131,811
     - 19,084
     - 19,022
     - +450.8
     - ``word4_dynamic_r`` to ``dynamic_wdata``
   * - nd_search
     - 130,699
     - 20,757
     - 17,455
     - +1,211.2
     - to ``g_lane[3].u_lane.acc_r``
   * - nd_peak
     - 71,169
     - 10,725
     - 9,490
     - +371.2
     - ``u_rules.beat_r`` to ``u_rules.s2_thr_ok_r``
   * - nd_scheduler
     - 71,630
     - 8,416
     - 9,098
     - +373.5
     - ``u_search.issue_index_r`` to ``u_search.job_r``
   * - nd_fht_dpdi
     - 27,022
     - 3,530
     - 7,038
     - +388.2
     - ``u_dpdi.add_shift_r`` to ``u_dpdi.acc_sum_im_r``
   * - nd_ingress
     - 48,935
     - 8,141
     - 6,700
     - +518.2
     - ``product_stage_r`` to ``level_stage_r``
   * - nd_regs
     - 43,044
     - 6,437
     - 5,918
     - +368.5
     - ``i_apb_pwdata`` to ``pready_r``
   * - nd_noise
     - 25,448
     - 4,359
     - 3,772
     - +391.6
     - ``job_carrier_r`` to ``lim_prod_r``
   * - nd_estimator
     - 9,102
     - 1,296
     - 1,258
     - +375.3
     - ``u_cordic_first.iter_r`` to ``u_cordic_first.o_x``
   * - nd_codegen
     - 5,471
     - 1,301
     - 821
     - +1,731.6
     - ``step_r`` to ``o_table``
   * - nd_report_dma
     - 2,007
     - 237
     - 754
     - +826.5
     - ``ring_wr_r`` to ``ring_wr_r``

The failing endpoints are address bits 1, 3, 4, 5 and 7 of all 33 ring banks
(-15.9 to -80.7 ps). Each path starts at the round-robin pointer of the
verification fetch (``u_verify.u_fetch.rr_r``), goes through the fetch request
select, the arbiter of nd_sample_mem and the add that forms the global ring
word from carrier and word, and reaches the 33 macros through one gate. The
logic arrives at that gate after 1,272 ps, and the unbuffered fanout of 33 macro
pins adds 1,058 ps. Placement will buffer the fanout, but the address must still
cross the whole macro array in less than 1 ns after a request select, an
arbiter and a wide add, so the access should be registered before the macros.

Of the five largest units, the rings of nd_sample_mem are at the envelope
(2,162,688 bits for the 2,121,728 that sixteen carriers of 2·4096 + 96 chips
need), and so are the search accumulators (48 lanes × 16 phases × two 10-bit
sums, the width that 32 chips at level 15 need at M = 512). nd_controller keeps
each context's last Cpre statistic and the same value times the sidelobe
fraction in flops (2 × 64 × 32 bits), so one of the two arrays is duplicated
state, and its timeout deadlines are 34-bit cycle stamps, where a wrap-safe compare
over (R+1)·N_W chips at 1.28 Mcps needs 26 bits. nd_verify keeps about 4,900 flops of per-context dispatch
state (next chip, blocks left, hypothesis, key and the two minimum positions)
beside the context-state RAM. nd_peak holds the statistics of two jobs at 32
bits (3,072 flops of history and 2,752 of candidate lists), which is what the
one-deep pre-emption of a search job needs.

Every stage must hold one multiply, or one add or compare wider than 16 bits.
The coarse netlist of an earlier snapshot (Yosys after ``proc``, ``opt`` and
``wreduce``) was searched for register-to-register paths through two such
operators. A comparison with zero is the sign bit of a subtraction and was not
counted. The paths found are listed below. No path holds a multiply followed
by a wide add. The search has not been repeated on the commit above.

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

The failing paths of a first whole-block run, made with mocked memories, were
fixed in the RTL and each unit was synthesized again on its own
(``scripts/orfs.sh synth <unit>`` with mocked memories over 7,000 bits, slow
corner, 2,350 ps). These fixes are in the commit of the synthesis section.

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
Every layout below was run with ``NUM_CORES=3 scripts/orfs.sh pnr <unit>`` on a
clone of the repository. The RTL of every layout is that of commit 3cf0fdc,
and the commit in the table is that of the configuration and scripts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells after synthesis
     - Cells after layout
     - Routed
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Result
   * - nd_codegen
     - 8cda9f5
     - 4,545
     - 10,294
     - Yes
     - 0
     - +825.2
     - +42.8
     - +1,142.4
     - +15.2
     - Passed
   * - nd_estimator
     - 5736780
     - 10,375
     - 12,574
     - Yes
     - 0
     - +263.2
     - +26.0
     - +345.7
     - -4.0 (TNS -214.8)
     - Failed, hold margin 10 ps
   * - nd_estimator
     - 8cda9f5
     - 10,375
     - 14,774
     - Yes
     - 0
     - +231.3
     - +40.4
     - +331.6
     - +11.9
     - Passed

Routed means that the routed database has no signal net without wires. The
cells after layout leave out fill cells and include the tap cells, the port
buffers and every buffer that timing repair inserted.

The last hold repair of the flow runs after global routing, on global-route
parasitics. These put the fast-corner clock insertion of nd_estimator at
96.2 ps, where the routed tree gives 79.1 ps, so a register that drives an
output port directly lost 17 ps of hold after routing. The first nd_estimator
layout, with a 10 ps margin in that pass, ended with -4.0 ps of hold at BC on
such outputs. The configuration therefore repairs hold to a margin of 30 ps
(``ND_GRT_HOLD_MARGIN``) in the global-route pass only. The second
nd_estimator layout started again from the database of the first after clock
tree synthesis and ended with +11.9 ps of hold at BC. Paths between two
registers see the same change of insertion delay at both ends and do not need
the margin, but the repair cannot tell them apart. The margin is not used at
clock tree synthesis, where it would add buffers on estimates that are further
off (102.7 ps of insertion delay for the same register).

The margin costs buffers on every output that a register drives directly,
because the minimum output delay of -94 ps asks for about 144 ps of data
arrival at the fast corner. The first nd_codegen layout stopped at the hold
buffer cap of the flow (a fifth of the instances, 1,206 buffers) with every
endpoint at +8.0 ps or better. syn/grt_hold.tcl raises the cap of the
global-route pass to half of the instances (``ND_GRT_HOLD_BUFFERS``), and the
second layout, started again from the same clock tree, inserted 2,111 hold
buffers there. Most of the 5,749 cells that the layout added to nd_codegen are port
buffers (1,264) and hold buffers (2,123) on the 1,248 bits of its registered
table output.

Gate-level check
----------------

scripts/gate_sim.sh compiles the synthesized netlist of a unit with the ASAP7
RVT cell models and empty.v in Icarus, and runs the unit's testbench from
dv/gate/. Every flop starts unknown. The nd_regs testbench confirms that the
outputs are unknown before the first edge, holds reset for four cycles and
checks that every output bit is 0 or 1. It then reads ID in the first cycle
after reset and VERSION after it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Check
     - Result
   * - nd_regs
     - Every output known after reset (1,375 bits)
     - Passed
   * - nd_regs
     - ID read in the first cycle after reset, one wait state, 0x4E445241
     - Passed
   * - nd_regs
     - VERSION read, known data, no PSLVERR
     - Passed

Icarus prints "ifnone with an edge-sensitive path is not supported" for the
flop models. Timing is not simulated, so the message does not affect the
result.

Not run
-------

* Layout of the whole block.
* Layout of nd_report_dma, nd_noise, nd_fht_dpdi and nd_sample_mem. Each is
  under the cell limit (about 2,000, 25,000, 27,000 and 19,000 cells in the
  whole-block netlist) but was not run for lack of time.
* Layout of nd_regs, nd_ingress, nd_peak, nd_scheduler, nd_controller,
  nd_verify and nd_search, which are past 40,000 cells (43,000 to 133,000 in
  the whole-block netlist). Only nd_controller has a size parameter
  (``CONTEXTS`` and ``TOMBSTONES``), which the flow sets from
  ``VERILOG_TOP_PARAMS``. Synthesized alone with
  ``VERILOG_TOP_PARAMS="CONTEXTS 16 TOMBSTONES 16" scripts/orfs.sh synth
  nd_controller`` it has 55,664 cells (worst slack +316.7 ps at WC), and with
  8 and 8 it has 49,484 cells (+368.8 ps), because its state memories then
  fall below the macro size and become flops. Neither fits under the limit, so no reduced
  nd_controller was laid out. The other six units have no parameter that sets
  their size, so they cannot be laid out smaller without an RTL change.
* Setup and hold at the fast and slow corners with the parasitics of a layout
  of the whole block, and timing of the ports between units, which are only
  modelled by the port delays.
* A top-level test on the synthesized netlist. The gate-level check covers
  nd_regs only.
