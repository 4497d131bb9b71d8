Implementation
==============

Noddy-RACH is built on ASAP7 with the OpenROAD flow scripts, which you must
install in ``$FLOW_HOME``. One configuration (syn/config.mk) and one
constraint file (syn/constraints.sdc) serve the whole block and every unit.
The clock is 2,350 ps (425 MHz), and setup and hold are checked at the slow
corner (WC) and the fast corner (BC). Release 1.0 is the RTL of commit
f2c030d. Every figure below names the make target and the commit it was
measured on.

The whole block is synthesized and timed at full size (``make synth``). It is
far past the size that one layout can route, so ``make pnr`` lays it out unit
by unit, each unit as its own top level under the same configuration and
constraints, and eight units at a reduced size.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - Command
     - Result
   * - ``make synth``
     - Synthesis of nd_rach_top, a slow-corner timing report and the area of
       each unit
   * - ``scripts/orfs.sh synth <unit>``
     - Synthesis and timing of one unit at full size
   * - ``make pnr``
     - Layout of every unit in turn through routing, then timing at both
       corners
   * - ``scripts/orfs.sh pnr <unit>``
     - Layout of one unit at its layout size
   * - ``scripts/orfs.sh place <unit>``
     - Floorplan and global placement of one unit, with the design area and
       the last placement iteration
   * - ``make lint-ports``
     - Input-to-output paths of every unit laid out alone, against
       syn/port_paths.txt (part of ``make lint``)
   * - ``make gate``
     - Reset from unknown state of every unit netlist and of the whole-block
       netlist in Icarus (see Gate-level checks)

Results go to build/synth/<top>/ and build/pnr/<top>/, and the flow log of a
run is flow.log in that folder. Set ``ND_SRC`` to run the flow on the RTL of
another copy of the repository instead of the working tree, and
``NUM_CORES`` to limit the threads of the flow (4 by default). ``make pnr``
takes the units in the order of ``ND_UNITS`` if it is set, so ``make pnr
ND_UNITS=nd_noise`` lays out one unit and says that only those units are
laid out. It ends with the number and the names of the units that did not
pass, and it fails if any did not. A unit is laid out at the size of
syn/layout_sizes.txt unless you set ``VERILOG_TOP_PARAMS`` yourself.

The synthesis timing report (timing.txt) gives the worst and total negative
slack, then one line per unit with its worst slack, its failing endpoints and
the register at the end of its worst path, then that path. Units are told
apart by the instance name of the endpoint register, which keeps the RTL
hierarchy in the flat netlist. Every endpoint and its slack is listed in
endpoints.txt. The synthesis step fails after the area table when the worst
slack is negative before rounding, when no path is timed, or when the report
lacks that figure. It fails before timing when a module or cell of the netlist
has no definition.

A unit layout passes when the router reports no violation, no signal net of
the routed database is without wires, the extracted parasitics of every driven
net reach all of its loads, and no setup or hold slack is negative
before rounding at either corner (syn/route_timing.tcl). A corner without a
timed path fails. The routed layout must also be timed at core_clock with a
period of 2,350 ps and a propagated clock. Every input but i_clk needs a
minimum and a maximum input delay, every output a minimum and a maximum output
delay, and no endpoint may be unconstrained. A missing figure fails the
layout. A unit of more than 60,000 cells after synthesis (``ND_MAX_CELLS``) is
refused before floorplanning and counted as not laid out, because its route
would need more memory and time than one layout can have.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - Clock period
     - 2,350 ps
     - 425 MHz target
   * - Clock uncertainty, setup
     - 50 ps
     - Cycle jitter and the skew estimate before clock tree synthesis
   * - Clock uncertainty, hold
     - 20 ps
     - A margin for the estimate of the tree before routing only
   * - Input delay, max
     - 940 ps (40 % of the period) after the clock at a register of the unit
     - Logic of the neighbouring unit, whose flop is on the same tree
   * - Output delay, max
     - 940 ps (40 % of the period)
     - Logic of the neighbouring unit
   * - Input delay, min
     - 41 ps after the clock at a register of the unit
     - Clock-to-Q of the launching flop, which is on the same tree
   * - Output delay, min
     - -94 ps (-4 % of the period)
     - Clock insertion delay of the capturing flop, taken as 100 ps
   * - False path
     - From ``i_rst_n`` to ``o_m_axi_awvalid``, ``o_m_axi_wvalid``,
       ``o_apb_pready``, ``o_apb_pslverr`` and ``o_irq``
     - Reset masks whose flops hold their reset value at the deassertion
       (below)

Hold has its own, smaller uncertainty because a hold check compares launch and
capture on the same clock edge, so cycle jitter does not apply, and after
clock tree synthesis the real skew is propagated. With the 50 ps of setup on
hold as well, hold repair padded nearly every short register-to-register
path at the fast corner.

Every input of a unit is driven by a flop of a neighbouring unit on the same
clock tree. The input delays are therefore referred to the clock pin of one
register of the unit (``-reference_pin``, the first register that
``all_registers`` returns), and the neighbour's flop is taken to be as late
as that register at each corner. Absolute minimum input delays failed hold on
every directly registered input of a large unit, whose flops take the clock
200 to 350 ps after the edge. OpenSTA keeps one reference pin for the minimum
and the maximum delay of a port, so the input maximum is referred as well.
Its setup check is then stricter than an absolute delay by the insertion
delay of that register, and it is the check that synthesis makes with ideal
clocks. The outputs keep absolute delays, because a referred maximum would
relax their setup check by the same amount.

The one timing exception is the false path from ``i_rst_n`` to five outputs
(``o_m_axi_awvalid``, ``o_m_axi_wvalid``, ``o_apb_pready``, ``o_apb_pslverr``
and ``o_irq``). Reset masks them in the cycle in which it is asserted, so that
no transfer is taken at a reset edge. AXI4 and APB let a reset drive valid and
ready low at any time, a transfer decided at the first reset edge is discarded
by the reset of both sides, and at the deassertion the masked flops still hold
their reset value, so the port stays low whatever the delay of the mask. The
other reset masks (``o_s_axis_tready``, ``o_m_axi_bready`` and the
``o_ending_ready`` of nd_estimator) rise with ``i_rst_n`` at the deassertion,
so their paths from it are timed. Paths from ``i_rst_n`` to flops stay timed
as well. Synthesis timing sets every path from ``i_rst_n`` false, because the
reset net is not buffered before placement.

Input-to-output paths
~~~~~~~~~~~~~~~~~~~~~

Under these delays a combinational path from an input port to an output port
of a unit laid out alone keeps 420 ps (2,350 - 50 - 940 - 940) less the clock
insertion delay of the reference register, which is a few hundred picoseconds
at WC, so it has almost no time. ``make lint-ports``
therefore looks for such paths in every unit of scripts/orfs.sh before a
layout is run. It reads each unit at its layout size in Yosys and selects, with a
Yosys ``select`` expression, the output ports that an input port other than
``i_clk`` reaches through combinational cells alone. A unit fails when an
output has input paths other than those listed for it in syn/port_paths.txt,
where each line gives its reason, or when a listed output has none, and the
target fails when any unit fails or cannot be read.

.. table:: Accepted input-to-output paths (syn/port_paths.txt)

   =============  ===========================================================  ===========
   Unit           Outputs                                                      Input
   =============  ===========================================================  ===========
   nd_report_dma  ``o_m_axi_awvalid``, ``o_m_axi_wvalid``, ``o_m_axi_bready``  ``i_rst_n``
   nd_estimator   ``o_ending_ready``                                           ``i_rst_n``
   nd_ingress     ``o_s_axis_tready``                                          ``i_rst_n``
   nd_regs        ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``               ``i_rst_n``
   =============  ===========================================================  ===========

Each is a reset mask. The false path above covers the two valids of
nd_report_dma and the three outputs of nd_regs. The paths to
``o_m_axi_bready``, ``o_ending_ready`` and ``o_s_axis_tready`` are timed, with
the 420 ps less the insertion delay of the reference register that every
input-to-output path has. ``o_m_axi_bready`` and ``o_s_axis_tready`` are
``i_rst_n`` itself. The other nine units have no such path.

Configuration
-------------

syn/config.mk sets the flow for every top. The settings that depart from the
flow's defaults are these.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4,096, nothing mocked
     - Every larger memory must map onto a macro (see Memories)
   * - ``MACRO_PLACE_HALO``
     - 2 um
     - Every unit except nd_sample_mem uses the automatic macro placer
   * - ``CORNERS``
     - WC and BC
     - Setup and hold at both corners
   * - ``ND_GRT_HOLD_MARGIN``
     - 20 ps, in the global-route pass only
     - The last hold repair runs on global-route parasitics, which put the
       fast-corner clock insertion about 17 ps later than the routed tree
       does, so a register that drives an output loses that much hold after
       routing. At clock tree synthesis the same margin would add far more
       buffers on estimates that are further off, so the default of 0 stays
       there.
   * - ``ND_GRT_HOLD_BUFFERS`` (syn/grt_hold.tcl)
     - Half of the instances, at clock tree synthesis and in the global-route
       pass
     - Hold repair buffers every register that drives an output, and
       nd_codegen (1,248 bits of registered table output) and nd_report_dma
       (the wide AXI write outputs) stopped at the flow's cap of a fifth of
       the instances
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 40 % and 0.55
     - Default of every unit not named below
   * - nd_regs
     - 15 % utilization
     - At 40 % its 2,505 um2 of cells would give a die edge of about 330 um,
       which holds about 3,400 of its 4,258 pins at four carriers
   * - nd_fht_dpdi
     - 30 % utilization, placement density 0.45
     - Spreads the cells for its detailed route, whose first pass at 40 % and
       0.55 ended with 7,194 violations
   * - nd_sample_mem
     - A die of its own and a fixed macro array
     - See Fixed macro floorplans

Memories
--------

The flow refuses an unmapped memory of more than 4,096 bits. With
``ND_ASAP7_MACROS`` defined, the RAM wrappers tile every memory of 4,096 bits
or more onto the ASAP7 macros. nd_ram_sp maps onto fakeregfile_64x64 used as
one port where it has at most 64 rows, and otherwise onto fakeram7_256x256 in
row banks of up to 256 rows. nd_ram_1r1w maps onto fakeregfile_32x46,
fakeregfile_64x64 or fakeregfile_128x64 in row banks of up to 128 rows.
Without the define the wrappers are the behavioural arrays that the tests use.
``make run-front_ram_macros`` checks every tiling against the behavioural
model and counts its macros.

============================================  =====================  ==========================
Memory                                        Rows x bits            Macros
============================================  =====================  ==========================
Sample rings (33 banks)                       256 x 256 each         33 fakeram7_256x256
DPDI state (two banks)                        96 x 323 each          12 fakeregfile_128x64
Verification segment-end state and run state  64 x 612 and 64 x 448  10 and 7 fakeregfile_64x64
Controller dynamic and static state           64 x 266 and 64 x 69   7 fakeregfile_64x64
Report memories of nd_report_dma (two)        32 x 128 each          6 fakeregfile_32x46
============================================  =====================  ==========================

The 75 macros hold 2,368,128 bits, against the 2.5 Mbit limit. The figure is
counted from the tiling of each memory by the wrappers, and ``make synth`` at
20c20f5 maps exactly those 75 (see Synthesis of the whole block). The release
RTL, whose two verification memories are 64 x 498 and 64 x 228 on 8 and 4
macros before the second branch of paired carriers, has 70 macros holding
2,347,648 bits, and ``make synth`` at f2c030d maps exactly those 70.

Sample memory arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~

Each ring bank of nd_sample_mem has one port, shared by the ingress write,
the verification fetch of nd_verify and the search fetch of nd_search in that
order, one access a cycle. nd_smem_arb grants the two reads from the three
valid bits, and nd_rach_top places it between the requesters and the memory.
The memory picks the address of the access from the same valid bits in the
same order. A write is never held and has no grant. A read that is not
granted makes no access, and its requester holds it unchanged until it is
granted.

==========  ============  ============  ======  ======  =================
i_wr_valid  i_vreq_valid  i_sreq_valid  o_vgnt  o_sgnt  Access
==========  ============  ============  ======  ======  =================
1           any           any           0       0       Ingress write
0           1             any           1       0       Verification read
0           0             1             0       1       Search read
0           0             0             0       0       None
==========  ============  ============  ======  ======  =================

.. list-table::
   :header-rows: 1

   * - nd_sample_mem port
     - Type
     - Description
   * - i_wr (in)
     - smem_wr_t
     - Ring write of nd_ingress
   * - i_vreq (in)
     - smem_req_t
     - Verification fetch of nd_verify
   * - i_sreq (in)
     - smem_req_t
     - Search fetch of nd_search
   * - i_vgnt, i_sgnt (in)
     - logic
     - Grants of nd_smem_arb, which must follow the table above
   * - o_rd (out)
     - smem_rd_t
     - Read word, source and tag, valid three cycles after the grant, from
       flops

The decoded access (the bank enables, the write enable, the row and the write
data) is registered ahead of the macros. The read word is an AND-OR of the
macro outputs with a registered copy of the one-hot bank enables, and it is
registered again at the port, so ``o_rd`` leaves flops and the path from the
macros ends inside the unit with the whole period. nd_search and nd_verify
match their reads by source and tag.

The grants are top-level glue because no laid-out unit can hold them. Formed
inside nd_sample_mem, they were an input-to-output path and failed setup in
its layout. The arbiter's two gates lie between the request and write outputs
of nd_search, nd_verify and nd_ingress and the grant inputs of the three
units, so only the whole-block synthesis times them. The assertions of
nd_sample_mem check that each grant comes with its request and no request
above it, and that every read the table serves is granted.

Layout sizes
------------

A reduced unit keeps the full width of the carrier, context, lane and bank
numbers on its ports and uses only their low bits, and it is meant for layout
only. The sizes are in syn/layout_sizes.txt, which scripts/orfs.sh passes to
Yosys as ``VERILOG_TOP_PARAMS``, and ``make lint`` checks every unit at its
layout size. A unit is reduced when its full size is past the cell limit of
``make pnr`` or would not route within the memory of the machine, and each
size keeps the unit near or below the 40,000 cells or so that route in about
an hour. nd_report_dma, nd_codegen, nd_estimator, nd_noise and
nd_fht_dpdi are laid out at full size. The full-size cells below are the split
of the whole-block netlist of ``make synth`` at f2c030d.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters of the layout
     - Cells at full size
     - Why this size
   * - nd_controller
     - ``CONTEXTS 2 TOMBSTONES 2 CARRIERS 2``
     - 186,257
     - The smallest that the counts give. The five word stages carry the word,
       the context records and the thresholds at full width whatever the
       counts. ``CARRIERS`` folds the carrier numbers above its size onto the
       lower ones at the top of the unit, because at four contexts and
       tombstones the unit had 6,065 pins, 4,768 of them per carrier, more than
       the 5,524 places of its die edge. With paired carriers the live-weight
       limit scales with the contexts (64 x ``CONTEXTS`` / 64).
   * - nd_search
     - ``LANES 6``
     - 133,221
     - Six lanes keep the sample and code lines, the feed, the lane
       accumulators, the offer merge and the pass control at full width. A lane
       above 31 differs only in that its valid bit also needs a pass wider than
       M = 128.
   * - nd_scheduler
     - ``CARRIERS 8``
     - 61,828
     - Past the cell limit at full size. Eight carriers keep the per-carrier
       state of half the carriers, and the ports still serve 16.
   * - nd_peak
     - ``CANDIDATES 2 CONTEXTS 2 TOMBSTONES 2 STAT_LANES 2``
     - 92,780
     - The smallest that its size check allows. The near-far state and
       threshold select of each of the 16 carriers and the two job states do
       not depend on these counts.
   * - nd_verify
     - ``LANES 2 CONTEXTS 2 CARRIERS 2 STATE_ROWS 64``
     - 124,619
     - ``CARRIERS`` sets the ring pins and the carrier selects of the
       dispatcher and fetch. ``STATE_ROWS`` keeps 64 rows in the run and DPDI
       RAMs, so that they still map onto the fakeregfile_64x64 of the full
       size (twelve in the release RTL, seventeen with paired carriers)
       instead of about 2,200 flops.
   * - nd_ingress
     - ``CARRIERS 9``
     - 48,618
     - The open ring words, AGC, slot timing and write positions of nine
       carriers. The unit folds the carrier numbers above its size onto the
       lower ones, so the count need not be a power of two.
   * - nd_regs
     - ``CARRIERS 4``
     - 45,544
     - Four sets of carrier registers (shadowed and active configuration,
       pending and restart flags, seven event counters), indexed by the low
       bits of the carrier number, so the count must be a power of two. The
       address map, the status read back and the admission check still serve 16
       carriers.
   * - nd_sample_mem
     - ``BANKS 12``
     - 7,331 (33 ring macros)
     - The global-word add, the bank decode and the read select stay at full
       width, and the carrier regions above the twelfth bank are dropped. An
       access there enables no bank and reads zero. The 12-bank layout already
       peaks at 17.7 GB.

Fixed macro floorplans
----------------------

Units with a fixed macro floorplan are placed from their own script, which
the flow reads as ``MACRO_PLACEMENT_TCL``, so the automatic macro placer finds
every macro fixed and skips its own placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Script
     - Macros at the layout size
     - Die at the layout size
     - Placement
   * - nd_sample_mem
     - syn/sample_mem_macros.tcl
     - 12 fakeram7_256x256
     - 331.83 by 202.5 um
     - Rows of at most 11 in bank order, bank 0 at the lower left, all R0, each
       macro with a pin channel on its left
   * - nd_verify
     - syn/verify_macros.tcl
     - 17 fakeregfile_64x64
     - 142.56 by 180.9 um
     - Three columns of up to six in name order, on the left and right edges
       and in the middle, the left column mirrored (MY) and the others R0, so
       that every macro's pins face a channel of cells

nd_sample_mem has this floorplan because the automatic placer left channels
between its ring macros that the power grid could not reach at a 2 um halo
(PDN-0179), and global placement did not converge at the platform's 10 um
halo. Every signal pin of the macro (256 read data bits, 256 write data bits,
the address and the controls) is on M4 on its left edge, 523 pins at a pitch
of 0.144 um along its whole height, so each macro faces a channel of its own.
syn/config.mk takes the bank count from ``VERILOG_TOP_PARAMS`` and gives the
script the shape of the array (``ND_SMEM_ROWS``, ``ND_SMEM_COLUMNS``). The die
is that of the full array less one column pitch for each missing column and
one row pitch for each missing row.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Die (``DIE_AREA``)
     - 598.32 by 297.54 um at 33 banks (3 rows of 11), 331.83 by 202.5 um at
       12 (2 rows of 6), core inset by 1.08 um (``CORE_AREA``)
   * - Column pitch and pin channel
     - 53.298 um, with a 20.05 um channel on the pin side of every macro
   * - Row pitch and channel between rows
     - 95.04 um and 11.04 um
   * - Cell rows in a pin channel
     - 16.05 um wide, after the 2 um row halo on each side
   * - Power straps in a pin channel
     - 2 or 3 VDD and VSS pairs on M5 (5.4 um pitch), with M6 straps across
       the macros every 5.4 um

The pin channels carry the read select and the buffers of the write data, so
their width is set by the 523 pin wires of each macro and by the straps, not
by cell area.

nd_verify has its own floorplan because the automatic placer put its macros in
rows along the bottom and top edges, 4 um apart, so that their 2 um halos
merged into one blockage 32 um high. Clock tree synthesis placed a leaf buffer
of ``i_clk`` inside it, next to the macros' clock pins, and detailed placement
could not move it the 27 um to a free row (DPL-0036). With the macros in
columns the cells sit in open channels between them, which every power strap
reaches. syn/verify_macros.tcl counts the macros of the netlist and takes as
few columns as fit the core height, at least two, the outer two on the edges
and any others evenly spaced between them. It stops with an error when a
column does not fit the core or leaves less than 20 um to the next, so the
width of the die in syn/config.mk must grow with the macro count. The two
channels of nd_verify are about 52 um wide each, about 18,500 um2 for the
cells.

Unit layouts
------------

The table gives, for each unit, the most recent layout that passed. Each row
is one run of ``scripts/orfs.sh pnr <unit>``, the step that ``make pnr`` takes
for the unit, on a copy of the commit given (``ND_SRC``), at the layout size
and with the configuration of that commit (see Layout sizes).

Every row but that of nd_sample_mem is of the RTL of main, with paired
carriers. nd_codegen, nd_verify, nd_search, nd_noise, nd_fht_dpdi, nd_peak
and nd_controller were laid out on copies of the commits given, whose RTL is
that of main, with the present syn/constraints.sdc. The nd_verify copy had the
floorplan of 5bb406d. nd_scheduler was laid out at 260c94b, nd_ingress at
23dd2a0, and nd_report_dma, nd_regs and nd_estimator at 72f5329, and the RTL
of these five units has not changed since. nd_sample_mem was laid out at
09b4b29 on the release RTL, which main leaves unchanged for the unit.

The layouts of nd_codegen, nd_verify, nd_search, nd_noise, nd_fht_dpdi,
nd_peak and nd_controller were timed with the routed-timing script of
361cb75, in their own run or in a second run on the routed layout, and each
has no port without a minimum and a maximum delay, no unconstrained endpoint and no open driver.
The rows of the other units were judged by the checks of their own commits,
which did not count ports, endpoints or open drivers. nd_report_dma, whose
reset false path ends at five outputs, was laid out again at 97dcbf6 with
the checks of 361cb75 and passed them, with the figures of its row.

The layouts of nd_search, nd_noise, nd_fht_dpdi, nd_peak and nd_controller
were taken to global route first, two or three at a time, and
``scripts/orfs.sh pnr <unit>`` then went on from that route, so that at most
two detailed routes shared the memory. The first detailed route of nd_fht_dpdi ran out of memory beside
that of nd_peak after 21 minutes and was run again alone, which its time does
not include. nd_sample_mem has no path from ``i_rst_n`` to an output, so the
false path of syn/constraints.sdc does not change its timing.

The cells after layout leave out fill cells and include tap cells, port
buffers and every buffer that timing repair inserted. For the rows of main
the run time is the sum of the elapsed times of the flow steps and the peak
memory the largest resident set of a step. For the others both are of the
whole run. The runs shared the machine with other layouts, syntheses and simulations, so
their times vary with the load.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis and after layout
     - Router violations
     - Unrouted nets
     - WC setup and hold (ps)
     - BC setup and hold (ps)
     - Run time and peak memory
     - Make target
     - Commit
   * - nd_report_dma
     - 2,674 and 5,095
     - 0
     - 0
     - +181.9 and +29.8
     - +296.4 and +6.3
     - 14 min, 2.1 GB
     - ``make pnr``
     - 72f5329
   * - nd_codegen
     - 4,545 and 6,009
     - 0
     - 0
     - +710.6 and +40.7
     - +1,074.3 and +9.8
     - 16 min, 2.7 GB
     - ``make pnr``
     - 4948f08
   * - nd_estimator
     - 13,576 and 14,007
     - 0
     - 0
     - +107.7 and +43.9
     - +261.0 and +22.7
     - 29 min, 4.3 GB
     - ``make pnr``
     - 72f5329
   * - nd_noise
     - 30,717 and 33,109
     - 0
     - 0
     - +112.2 and +26.6
     - +793.5 and +14.8
     - 1 h 19 min, 10.5 GB
     - ``make pnr``
     - 37e67fa
   * - nd_fht_dpdi
     - 29,629 and 33,434
     - 0
     - 0
     - +441.1 and +22.8
     - +934.1 and +0.4
     - 1 h 5 min, 15.1 GB
     - ``make pnr``
     - 37e67fa
   * - nd_sample_mem
     - 3,114 and 18,651
     - 0
     - 0
     - +743.7 and +21.6
     - +984.3 and +6.3
     - 54 min 20 s, 17.7 GB
     - ``make pnr``
     - 09b4b29, release RTL
   * - nd_regs
     - 21,084 and 23,837
     - 0
     - 0
     - +149.6 and +64.2
     - +775.5 and +26.3
     - 22 min, 11.8 GB
     - ``make pnr``
     - 72f5329
   * - nd_ingress
     - 33,189 and 35,720
     - 0
     - 0
     - +64.0 and +30.4
     - +216.2 and +16.7
     - 31 min, 12.2 GB
     - ``make pnr``
     - 23dd2a0
   * - nd_peak
     - 36,015 and 38,413
     - 0
     - 0
     - +115.7 and +31.7
     - +797.7 and +16.7
     - 1 h 47 min, 11.8 GB
     - ``make pnr``
     - 37e67fa
   * - nd_scheduler
     - 40,155 and 41,034
     - 0
     - 0
     - +37.0 and +23.7
     - +999.9 and +17.4
     - 66 min, 12.9 GB
     - ``make pnr``
     - 260c94b
   * - nd_controller
     - 30,750 and 35,550
     - 0
     - 0
     - +168.9 and +25.6
     - +822.9 and +13.4
     - 1 h 3 min, 12.6 GB
     - ``make pnr``
     - 37e67fa
   * - nd_verify
     - 44,347 and 52,378
     - 0
     - 0
     - +233.3 and +24.1
     - +828.5 and +5.4
     - 2 h 2 min, 17.5 GB
     - ``make pnr``
     - 5bb406d
   * - nd_search
     - 22,375 and 22,940
     - 0
     - 0
     - +567.7 and +36.7
     - +958.5 and +22.5
     - 49 min, 7.9 GB
     - ``make pnr``
     - 37e67fa

The worst WC setup path of nd_report_dma and nd_estimator is the timed path
from ``i_rst_n`` to the ready output that rises with it (``o_m_axi_bready``
and ``o_ending_ready``). That of nd_ingress runs from ``i_restart`` to the
chip count of a carrier. Those of nd_verify, nd_search, nd_noise, nd_fht_dpdi,
nd_peak and nd_controller start at input ports (``i_ctx_init``, ``i_rd``,
``i_glb``, ``i_offer`` and ``i_restart`` of the last two), whose input delay
takes 40 % of the period.

With the read word registered at the port, the worst WC setup path of
nd_sample_mem runs from the write request port ``i_wr`` to a bank enable
register. Its cells after layout are mostly the tap cells and hold buffers of
its 34,814 um2 die of macros.

Synthesis of the whole block
----------------------------

``make synth`` was run on a clean copy of commit 20c20f5, whose RTL is that
of main, with two threads on a machine shared with a layout, and took 23 min
and 3.0 GB. It keeps the fourteen instances of nd_rach_top as modules
(``SYNTH_KEEP_MODULES``), so that Yosys ``stat -liberty`` gives the cells and
area of each unit, and flattens below them. Every memory is mapped to the
macros and nothing is mocked. Timing is for the slow corner on the
synthesized netlist, with ideal clocks and without the buffering that
placement adds. The timing step links without black boxes, counts failing
checks on the unrounded slack, and reported ``failing checks 0``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result at 20c20f5
   * - Cells
     - 854,598, of which 116,315 are flops
   * - Area
     - 212,338 um2
   * - Macros
     - 75 (33 fakeram7_256x256, 12 fakeregfile_128x64, 24 fakeregfile_64x64, 6
       fakeregfile_32x46)
   * - Worst slack at WC
     - +421.4 ps, at ``o_second`` of the displacement stage of nd_controller
   * - Failing endpoints
     - None

.. table:: Cells, area and worst slack of each unit at 20c20f5

   =============  =======  ==========  ===============  ======================
   Unit           Cells    Area (um2)  Flop area (um2)  Worst slack at WC (ps)
   =============  =======  ==========  ===============  ======================
   nd_sample_mem  6,943    91,811.1    224.9            +836.1
   nd_controller  189,640  26,383.0    9,355.6          +421.4
   nd_verify      168,734  25,146.5    7,278.7          +845.4
   nd_search      136,216  18,156.0    7,575.4          +1,456.9
   nd_peak        94,327   12,283.3    4,784.8          +611.5
   nd_scheduler   72,557   9,277.9     3,178.8          +511.9
   nd_fht_dpdi    29,584   7,311.3     1,304.5          +1,115.9
   nd_regs        53,130   7,110.4     2,740.7          +526.5
   nd_ingress     52,287   7,106.0     3,070.2          +924.9
   nd_noise       30,224   4,393.9     1,792.2          +656.7
   nd_estimator   13,675   1,752.3     506.3            +888.4
   nd_report_dma  2,683    840.7       110.4            +966.1
   nd_codegen     4,545    761.3       474.2            +1,815.2
   =============  =======  ==========  ===============  ======================

The cells and area of each unit come from the ``stat -liberty`` report of the
flow (synth_stat.txt), and the worst slack of each unit from timing.txt. The
macros are counted in nd_sample_mem, nd_verify, nd_search and nd_fht_dpdi,
whose areas include them. Kept unit boundaries stop Yosys from removing logic
behind outputs that the next unit leaves unused. On the release RTL the kept
boundaries made the block about 2,400 um2 larger than a flat synthesis (202,170
um2 and 776,113 cells at f2c030d).

Each pipeline stage is meant to hold at most one multiply, or one add or
compare wider than 16 bits. The netlist is not searched for chains of such
operators, because ``make synth`` times the real paths of the whole block, and
at 20c20f5 no path fails.

Of the five largest units, the rings of nd_sample_mem are at the envelope
(2,162,688 bits for the 2,121,728 that sixteen carriers of 2·4096 + 96 chips
need), and so are the search accumulators (48 lanes × 16 phases × two 10-bit
sums, the width that 32 chips at level 15 need at M = 512). nd_verify keeps
about 4,900 flops of per-context dispatch state (next chip, blocks left,
hypothesis, key and the two minimum positions) beside its context-state RAM.
nd_peak holds the statistics of two jobs at 32 bits (3,072 flops of history
and 2,752 of candidate lists), which the one-deep pre-emption of a search job
needs. nd_controller stores its timeout deadlines in 28 bits, rounded up to
the scan cycle of each context, and keeps the tombstone placement order as a
64-slot queue of entry numbers. The area that the release leaves uncut is
listed in doc/known_issues.rst.

Gate-level checks
-----------------

The synthesized netlists are simulated outside ``make test``. A target
synthesizes a missing or out-of-date netlist in build/synth with
scripts/orfs.sh first. Set ``GATE_SYNTH`` to take the netlists from another
build folder, for example one synthesized from a copy with ``ND_SRC``.

.. list-table::
   :header-rows: 1

   * - Target
     - Check
   * - ``make gate``
     - Reset from unknown state of every unit and of the whole block in Icarus
   * - ``make gate-<unit>``
     - The same for one unit, or for nd_rach_top
   * - ``make gate-cells``
     - Proof that the Liberty function of every combinational cell equals its
       vendor model
   * - ``make gate-back``, ``make gate-front``, ``make gate-search``
     - Unit testbenches on the netlists of four units
   * - ``make gate-top``
     - top_single on the whole-block netlist in Verilator
   * - ``make gate-top-mixed``
     - top_single with the unit netlists of ``GATE_MIXED_UNITS`` in the RTL top
       level
   * - ``make gate-top-units``
     - top_single once for each unit of ``GATE_TOP_UNITS``, with that unit's
       netlist alone in the RTL top level

Netlists for simulation
~~~~~~~~~~~~~~~~~~~~~~~

Every check runs on a copy of the netlist that Yosys has flattened onto the
cell functions of the flow's Liberty files, so Icarus and Verilator read plain
assignments and flops and no cell model. With the vendor cell models,
Verilator did not finish converting the netlists of nd_search and nd_verify
in 40 minutes. dv/gate/flatten.tcl reads the five RVT Liberty files of the
slow corner that the flow maps onto (AO, INVBUF, OA, SEQ and SIMPLE) with
``read_liberty``, which turns the function of each cell into gates and each
``ff`` group into a flop. The Liberty files of the five memory macros are read
as black boxes, so the macros stay instances and are simulated by the models
in dv/front/models. Yosys then flattens the netlist, renames the module with
the suffix _netlist and writes it with its port list to
build/gate/flat/<unit>_netlist.v and .v.ports. A netlist that instantiates a
cell Yosys did not read stops the flattening as an unknown module.

Yosys reads 192 of the 202 cells in the five files. The ten clock-gating cells
(ICGx1 to ICGx8DC) are left out (``-ignore_miss_func``), because their latch
is a ``statetable`` on an internal pin, which ``read_liberty`` does not take.
The flow inserts no clock gates, so no netlist contains them.

``make gate-cells`` proves each of the 169 combinational RVT cells equal to
its vendor model for every input value (Yosys ``miter`` and ``sat``). The
vendor models are read without their specify blocks and flop primitives. All
169 cells are equal, and the check fails with AND2x2 changed to an OR in a
copy of the models. The flops are not compared, because their vendor models
are UDP tables.

Every process of a flattening, an Icarus check or a Verilator build is held to
``GATE_MEM_LIMIT`` MB of virtual memory (8,192 by default) with ``ulimit``.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-<unit>`` runs ``scripts/gate_sim.sh <unit> <netlist>`` on the
flattened netlist. The script writes a testbench from the port list
(dv/gate/gate_bench.py) and compiles it in Icarus with a copy of the netlist
and the macro models. In that copy dv/gate/icarus_flops.py gathers the flops,
which Yosys writes one process each, into banks of 256 flops of one clock
(dv/gate/gate_flops.sv), because Icarus compiles a flat netlist in a time
that grows with the square of its processes. The script refuses a netlist
with any process other than a rising-edge flop. The banked copy was checked
three ways: the nd_regs register bench gave the same log on the banked and
unbanked copies, a copy of nd_codegen with ``o_table_ready`` held unknown
still failed, and a netlist with a falling-edge process was refused.

Every flop and every macro row starts unknown. The testbench drives every
input to 0, holds ``i_rst_n`` low for four cycles and then runs 16 idle
cycles. It fails if no output bit is unknown before the first edge, and if any
output bit is unknown after the fourth reset edge or in any idle cycle.
nd_regs also runs dv/gate/nd_regs_gate_tb.sv, which reads ID in the first
cycle after reset (one wait state, 0x4E445241) and then VERSION.

The payload of a record may stay unknown while its valid bit is 0.
dv/gate/excused.txt lists each such field with its valid bit and the reason.
No valid, ready, state, enable, interrupt or count output is excused, and an
excused field must be known in any cycle in which its valid bit is 1. Only the
slot bit of the quiet mark of nd_noise (``o_job_quiet``) is unknown after
reset while its valid bit is 0, because it is shifted in from a pipeline
without reset. It is known from the fourth cycle after reset. A copy of
nd_estimator with the reset of its report valid flop removed failed the check,
with ``o_report_valid`` unknown in reset and in every idle cycle (run with the
vendor cell models, before the netlists were flattened).

Each netlist below was synthesized with ``scripts/orfs.sh synth <unit>`` from
a copy of the commit given. For the commits earlier than
f2c030d, ``git diff --stat <commit> f2c030d`` lists no RTL file of the unit,
and 4f90eed and f2c030d have the release RTL. Excused counts the output bits that may stay
unknown while their valid bit is 0. The time is that of ``make gate-<unit>``,
flattening included, on a machine loaded with unit layouts and simulations.

=============  =======  ============  ===========  =======  ==================  ======
Unit           Commit   Cells         Output bits  Excused  Time                Result
=============  =======  ============  ===========  =======  ==================  ======
nd_report_dma  23dd2a0  2,674         268          168      Not recorded        Passed
nd_codegen     0595055  4,545         1,249        1,248    2.7 s               Passed
nd_estimator   23dd2a0  13,576        258          256      Not recorded        Passed
nd_sample_mem  4f90eed  Not recorded  266          256      Not recorded        Passed
nd_fht_dpdi    0595055  29,518        142          140      12 s                Passed
nd_noise       0595055  30,239        2,066        1        11 s                Passed
nd_ingress     23dd2a0  52,358        1,427        330      Not recorded        Passed
nd_regs        23dd2a0  60,372        1,695        0        Not recorded        Passed
nd_scheduler   20c20f5  72,426        743          33       2 min 36 s          Passed
nd_peak        0595055  92,313        131          116      28 s                Passed
nd_verify      87a4060  128,225       903          349      1 min 5 s           Passed
nd_search      0595055  136,176       122          14       57 s                Passed
nd_controller  64299b3  187,706       3,847        3,096    2 min 52 s          Passed
nd_rach_top    f2c030d  776,113       249          168      5 min 23 s, 7.7 GB  Passed
=============  =======  ============  ===========  =======  ==================  ======

The whole-block check took the netlist of ``make synth`` at f2c030d, and its
flattening took 214 s. 196 of its output bits are unknown before the first
edge, and every one of the 249 output bits in 19 ports is known after the
fourth reset edge and in the 16 idle cycles, with ``o_m_axi_awaddr`` excused
while ``o_m_axi_awvalid`` is low and ``o_m_axi_wdata`` while
``o_m_axi_wvalid`` is low. The flattening needs about 8 GB free.

Unknown values pass through the gates that Yosys writes as through the
Verilog operators, which can be more pessimistic than a vendor model.

Unit testbenches on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-back``, ``make gate-front`` and ``make gate-search`` build the
testbenches of four units in Verilator with the unit's netlist behind an
adapter (below) in place of its RTL, the other modules of the testbench in
RTL, and random initial state (``+verilator+rand+reset+2``). Verilator
simulates two states, so these runs check function, and unknown values are
left to the reset check.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Tests
     - Result
   * - ``make gate-back``
     - nd_estimator and nd_report_dma of 0595055
     - back_est_cordic, back_est_throughput, back_est_reset, back_est_wide_sum,
       back_dma_burst, back_dma_backpressure, back_dma_drop, back_dma_error,
       back_dma_coalesce, back_dma_disable
     - Passed, all 10
   * - ``make gate-search``
     - nd_fht_dpdi of 0595055
     - search_m256, search_restart
     - Passed, both
   * - ``make gate-front``
     - nd_sample_mem of e66ff06, before the read register
     - front_smem, front_chain
     - Passed, both. Not run on the release netlist.

The estimator testbench compares the normalized sum at the CORDIC input with
its own model through ``u_dut.u_cordic_first``, an instance that only the RTL
has. The gate build defines ``ND_GATE``, which leaves that probe out, so on a
netlist the normalization is checked only through the frequency of every
report, which is compared bit for bit with the testbench's model and the
reference model. The C++ compile of ``make gate-back`` took 6 min 26 s and
1.58 GB at 0595055, most of it in the estimator testbench.

Top-level test on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top-mixed`` builds the top-level harness of dv/top in Verilator
with the netlists of the units in ``GATE_MIXED_UNITS`` in place of their RTL
and runs top_single, the shortest test that carries a preamble from the
sample port to a report that is compared with the model (``GATE_TOP_TEST``
names another test). By default the units are nd_sample_mem, nd_fht_dpdi,
nd_estimator and nd_report_dma. ``make gate-top`` is the same build with the
whole-block netlist in place of nd_rach_top. ``make gate-top-units`` runs it
once for each unit with that unit's netlist alone, and counts a unit whose
build and run do not finish within ``GATE_UNIT_TIMEOUT`` (4,800 s) as failed.

A netlist replaces its unit through an adapter. dv/gate/gate_adapter.py copies
the module header of the unit from its RTL and connects each port to the
netlist port of the same name with a streaming concatenation, which packs an
unpacked array element 0 first, as Yosys flattens it. The script stops when
the header and the netlist have a different number of ports, and the adapter
stops the build on a port whose width differs. Each build converts the design
in Verilator and compiles the C++ in two timed steps, and prints the time and
the largest process of each. Verilator writes 16 groups of C++
(``GATE_GROUPS``), and both steps use two jobs (``GATE_JOBS``).

Every unit netlist of the release RTL except nd_sample_mem's ran in top_single
in one of five groups, each group in one build with the RTL top of commit
64299b3, which differs from the release only in nd_sample_mem, nd_smem_arb
and nd_rach_top. Group D held the nd_sample_mem netlist of 64299b3, before the
grants moved out and the read register. The nd_sample_mem netlist of the
release ran alone in the RTL top of commit 4f90eed, whose RTL is that of the
release (``make gate-top-units GATE_TOP_UNITS=nd_sample_mem``).
The netlists of nd_report_dma, nd_regs, nd_scheduler, nd_estimator and
nd_ingress of commit 23dd2a0 ran together as group F, in the RTL top of that
commit, and the nd_scheduler netlist of 20c20f5 ran alone in the RTL top of
20c20f5.

.. code-block:: sh

   make gate-top-mixed GATE_MIXED_UNITS="nd_peak nd_ingress nd_codegen nd_report_dma" GATE_MIXED_BUILD=build/gate/groupA
   make gate-top-mixed GATE_MIXED_UNITS="nd_search nd_estimator" GATE_MIXED_BUILD=build/gate/groupB
   make gate-top-mixed GATE_MIXED_UNITS="nd_verify nd_fht_dpdi" GATE_MIXED_BUILD=build/gate/groupC
   make gate-top-mixed GATE_MIXED_UNITS="nd_scheduler nd_regs nd_noise nd_sample_mem" GATE_MIXED_BUILD=build/gate/groupD
   make gate-top-mixed GATE_MIXED_UNITS="nd_controller" GATE_MIXED_BUILD=build/gate/groupE
   make gate-top-mixed GATE_MIXED_UNITS="nd_report_dma nd_regs nd_scheduler nd_estimator nd_ingress" GATE_MIXED_BUILD=build/gate/groupF
   make gate-top-units GATE_TOP_UNITS=nd_scheduler

.. list-table::
   :header-rows: 1

   * - Netlists
     - Cells
     - Verilator conversion
     - C++ compile
     - top_single
   * - A: nd_peak, nd_ingress, nd_codegen, nd_report_dma (64299b3)
     - 149,133
     - 2 min 56 s, 1.75 GB
     - 5 min 32 s, 0.61 GB
     - Passed, 736,882 cycles in 401 s
   * - B: nd_search, nd_estimator (64299b3)
     - 149,738
     - 2 min 25 s, 1.80 GB
     - 8 min 53 s, 0.82 GB
     - Passed, 736,882 cycles in 280 s
   * - C: nd_verify, nd_fht_dpdi (64299b3)
     - 157,743
     - 2 min 42 s, 2.02 GB
     - 6 min 33 s, 1.11 GB
     - Passed, 736,882 cycles in 259 s
   * - D: nd_scheduler, nd_regs, nd_noise, nd_sample_mem (64299b3)
     - 170,682
     - 3 min 54 s, 2.22 GB
     - 7 min 15 s, 0.87 GB
     - Passed, 736,882 cycles in 415 s
   * - E: nd_controller (64299b3)
     - 187,706
     - 3 min 3 s, 2.42 GB
     - 6 min 51 s, 0.63 GB
     - Passed, 736,882 cycles in 540 s
   * - nd_sample_mem of the release (4f90eed)
     - Not recorded
     - 20 s
     - 1 min 51 s
     - Passed
   * - F: nd_report_dma, nd_regs, nd_scheduler, nd_estimator, nd_ingress
       (23dd2a0)
     - 203,836
     - 2 min 19 s, 2.54 GB
     - 4 min 15 s, 0.82 GB
     - Passed, 736,882 cycles in 188 s
   * - nd_scheduler (20c20f5)
     - 72,426
     - 35 s, 1.02 GB
     - 1 min 48 s, 0.61 GB
     - Passed, 736,882 cycles in 64 s

The cells of a group are the sum of its netlists after synthesis. Groups A to
E were built with ``GATE_MEM_LIMIT=6144`` on a loaded machine. Every group
gave the same report at cycle 601,665 (carrier 0, signature 5, timing 2366,
frequency 5210), and the harness compared it with the model's prediction.

``make gate-top`` needs ``GATE_MEM_LIMIT`` raised past its default. On the
whole-block netlist of commit 6d304a0 with ``GATE_MEM_LIMIT=11264`` its
conversion took 10 min 13 s and 9.04 GB and its C++ compile 29 min 26 s and
1.78 GB. top_single then reached cycle 4,068 of 736,882 in 293 s, so it needs
about 15 hours, and it has not been run to the end (doc/known_issues.rst).

Continuous integration
----------------------

``make ci`` is the test command that CI runs, through ``.ci/run``, which
installs what the checks need on a fresh machine, checks that every tool is on
the path and then runs ``make ci``. It puts lint, test, elab, formal and
coverage in one make schedule of ``CI_JOBS`` jobs, the number of cores by
default, and runs the mutants in a second make of ``CI_MUTANT_JOBS`` jobs (as
many by default). Each target also runs alone.

Each test area's simulators are built once, with assertions and with line,
branch and cover-point coverage, and shared by its tests. Every test runs
once, and its run gives both its result for ``make test`` and its coverage
data (build/cov/data) for ``make coverage``. Run alone, ``make coverage`` runs
the tests it scores, those of the areas in ``COV_AREAS`` (every area by
default) less the exclusions of dv/cov/exclusions.txt. An area's simulators
are the variables ``<AREA>_SIM`` and ``<AREA>_<NAME>_SIM`` of its tests.mk,
built with the ``verilate`` function of the Makefile, and the tests first
check that every file two tests need is one of them.

Every area build starts at once, the top level first, except that the
back-end and peak builds, whose compilers take 2 to 3 GB each, take turns.
The top-level tests start longest first. The mutants start once the top-level
build is done and run at a lower priority, so they take the cores that the
other checks leave idle. The eqy proofs start first, then the mutants of the
units whose mutants take longest. Each mutant copy builds its simulator
without coverage and with one compile job, and ccache shares the Verilator
runtime and the bench C++ among the copies. A check that fails, does not
finish, or cannot find its tool fails ``make ci``.

``.ci/run`` ran in a clean clone of commit 44a42b5 with an empty HOME and
eight jobs on an 8-core machine, and every check passed. ``make ci`` took
2,012 s, and its first minutes shared the machine with a gate-level build.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (44a42b5 in ``make ci``)
   * - ``make lint``, ``make elab``
     - Passed
   * - ``make test``
     - 288 of 291 tests pass, controller_restart_cand, top_running_pair and
       top_random_pair_1 fail as listed known failures
   * - ``make coverage``
     - 99.3 % of lines, 98.2 % of branches, 49 of 49 cover points, with the
       three failing tests excluded
   * - ``make formal``
     - 8 of 8 proofs
   * - ``make mutants``
     - 32 killed, m17 proved equivalent by eqy, m23 and m29 waived

On the release RTL (f28e391 in ``make ci``) the same checks passed with 226
of 227 tests, 99.2 % of lines, 97.8 % of branches, 29 of 29 cover points, 4
of 4 proofs and 27 mutants killed.

Eighteen top-level tests are left out of ``make test`` to keep CI near its
time. Run them with ``make run-top_<name>``: the seven tests of pairs
(top_pair_sweep_boundary, top_pair_sweep_commit, top_pair_sweep_enable,
top_pair_sweep_code, top_pair_envelope, top_pair_late_find and
top_pair_running_reject), and top_churn, top_renew_evict_long,
top_renew_scan and top_renew_scan_pass1 (3.0 million cycles, about 14 minutes
each), top_sidelobe_write (5.0 million cycles, about 9 minutes), top_slow_long
(N_W 2048 and 4096 at 1.28 Mcps and R 16 at the full CAPACITY, 8.6 million
cycles, about 32 minutes), top_stall_full, top_stop_full and top_reset_full
(0.26 to 0.55 million cycles, one to five minutes), and
top_verify_load_aligned and top_verify_load_commit (variants of
top_verify_load). The times are from a shared 8-core machine.

Run alone, ``make test``, ``make coverage``, ``make formal`` and ``make
mutants`` take ``TEST_JOBS``, ``COV_JOBS``, ``FORMAL_JOBS`` and
``MUTANT_JOBS`` jobs. A test that runs past ``TEST_TIMEOUT`` seconds (1,800 by
default) counts as failed. The logs are in build/logs, build/cov,
build/formal and build/mutants, and build/ci keeps the output of each check of
the last ``make ci``.

Not run
-------

* Layout of the whole block, and setup and hold with the parasitics of such
  a layout. The ports between units are timed only through the port delays
  of syn/constraints.sdc, and nd_smem_arb only by ``make synth``.
* Gate-level runs of nd_search, nd_fht_dpdi, nd_noise, nd_peak, nd_verify
  and nd_controller on the RTL of main, and ``make gate`` on the whole-block
  netlist of main. ``make gate-back`` and ``make gate-search`` ran only on
  netlists of the release RTL.
* top_single on the whole-block netlist (``make gate-top``), because it would
  take about 15 hours.
* top_single with each unit netlist alone in the RTL top (``make
  gate-top-units``), except nd_controller (group E), nd_scheduler and
  nd_sample_mem, and any other top-level test on a netlist.
* ``make gate-front`` on the nd_sample_mem netlist of the release.
* A gate-level reset with unknown or active inputs.
