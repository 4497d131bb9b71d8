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
   * - Clock uncertainty, setup
     - 50 ps
     - Cycle jitter and the skew estimate before clock tree synthesis
   * - Clock uncertainty, hold
     - 20 ps
     - A margin for the clock tree estimate only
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

Hold has its own uncertainty because a hold check compares the launch and the
capture on the same clock edge, so the cycle jitter that the setup figure holds
does not apply, and after clock tree synthesis the real skew is propagated.
With 50 ps on hold as well, every short register-to-register path at the fast
corner had to arrive 50 ps after the skew, and hold repair padded nearly every
path (18,187 buffers in nd_controller at clock tree synthesis). The clock, the
setup uncertainty and the port delays stayed as they were in that change.

The input delays model a port that is driven by a flop of another unit on the
same clock tree, so they are referred to the clock pin of one register of the
unit (``-reference_pin``, the first register that ``all_registers`` returns),
and the neighbour's flop is taken to be as late as that register at each
corner. OpenSTA keeps one reference pin for the minimum and the maximum delay
of a port, so the input maximum is referred as well. Its setup check is then
stricter than with an absolute delay by the insertion delay of that register,
and it is the check that synthesis makes with ideal clocks. The outputs keep
absolute delays, because a referred maximum would relax their setup check by
the same amount. The only exception in the synthesis timing is the false path
from ``i_rst_n``, because the reset net is not buffered before placement.

A combinational path from an input port to an output port is left almost no
time under these delays in a unit laid out alone, so ``make lint-ports`` looks
for such paths in every unit of scripts/orfs.sh before a layout is run. For
each unit, scripts/port_paths.py reads the design at its full size with Yosys
(``read_slang`` with ``SYNTHESIS`` and ``ND_ASAP7_MACROS``), flattens it and
follows the fan-in of every output bit through the combinational cells. The
search stops at flops, latches and memory write ports, and at the memory
macros, which are read as black boxes from their models in dv/front/models
because their Liberty gives the read data only an arc from the clock. An
asynchronous read of a register array passes from its address to its data.
Bitwise cells and multiplexers are followed bit by bit, and any other cell is
taken to pass every input bit to every output bit, so the check can report a
path that the gate netlist lacks but misses none that it has.
Every input except ``i_clk`` is a startpoint, ``i_rst_n`` included. The script
prints each output found with the input ports and bits that reach it. A unit
fails when an output has input paths other than those listed for it in
syn/port_paths.txt, where each line gives its reason, or when a listed output
has none, and the target fails when any unit fails or cannot be read. The 13
units take 40 to 50 s in all and less than 0.5 GB, so the check is part of
``make lint``. Run ``scripts/port_paths.py <unit>`` to check one unit against
no list. The check found these paths at commit 4927990. The grants of
nd_sample_mem have since moved to nd_smem_arb (see Sample memory arbitration),
and the unit has none.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Inputs
   * - nd_sample_mem
     - ``o_vgnt``
     - Valid bits of ``i_wr`` and ``i_vreq``
   * - nd_sample_mem
     - ``o_sgnt``
     - Valid bits of ``i_wr``, ``i_vreq`` and ``i_sreq``
   * - nd_report_dma
     - ``o_m_axi_awvalid``, ``o_m_axi_wvalid``, ``o_m_axi_bready``
     - ``i_rst_n``
   * - nd_estimator
     - ``o_ending_ready``
     - ``i_rst_n``
   * - nd_ingress
     - ``o_s_axis_tready``
     - ``i_rst_n``
   * - nd_regs
     - ``o_apb_pready``, ``o_apb_pslverr``, ``o_irq``
     - ``i_rst_n``

The other eight units had none. Each reset path masks a handshake or status
output in the cycle in which reset is asserted, so that no transfer is taken at
a reset edge. These paths need no timing, and syn/constraints.sdc sets every
path from ``i_rst_n`` to an output false. AXI4 and APB let a reset drive valid
and ready low at any time, a transfer decided at the first reset edge is
discarded by the reset of both sides, and at the deassertion the masked flops
still hold their reset value, so the port stays low whatever the delay of the
mask. Paths from ``i_rst_n`` to flops stay timed. The layouts of nd_search and
nd_peak under the referred input delays were run before this exception, which
touches neither of them, because neither has such a path.

The earlier constraint gave the input delays as 141 ps (minimum) and 940 ps
(maximum) after the ideal clock edge. The minimum assumed 100 ps of insertion
delay at the fast corner, which the trees of the small units had, and the
present minimum is that figure less 100 ps. With a 30 ps minimum input delay
before that, the flow had to repair up to 180 ps of hold on the inputs of
nd_estimator and nd_noise, and both layouts stopped at the hold buffer limit.
The absolute minimum did not follow the tree of a larger unit. nd_peak at
``CANDIDATES 8 CONTEXTS 4 TOMBSTONES 4 STAT_LANES 2`` (47,182 cells) was laid
out through clock tree synthesis without its hold repair
(``SKIP_CTS_REPAIR_TIMING=1``) and timed on that database with placement
parasitics, once with each constraint. The referred run was timed with the
outputs absolute as they are now.

.. list-table::
   :header-rows: 1

   * - Figure
     - Absolute, WC
     - Absolute, BC
     - Referred, WC
     - Referred, BC
   * - Clock insertion delay, earliest and latest register (ps)
     - 296.6 and 350.0
     - 198.8 and 242.6
     - 297.4 and 347.2
     - 198.4 and 240.1
   * - Hold endpoints below zero
     - 314, all from inputs
     - 329, 321 from inputs
     - 0
     - 21, all between registers
   * - Worst hold slack from an input (ps)
     - -193.0
     - -97.7
     - +17.8
     - +13.2
   * - Worst hold slack between registers (ps)
     - +23.3
     - -9.6
     - +26.1
     - -5.8
   * - Worst hold slack at an output (ps)
     - +326.2
     - +162.8
     - +324.7
     - +161.7
   * - Worst setup slack from an input (ps)
     - +436.9
     - +971.6
     - +104.0
     - +756.5

Every failing input is registered directly (``i_stat`` to ``stat_r`` was the
worst). Its data left the port at 141 ps, while the capturing flop took its
clock 231 ps (BC) to 341 ps (WC) after the edge, so the check asked the
neighbour's flop to launch 100 to 250 ps ahead of every flop of the unit on the
same tree. The few register pairs below zero are the skew between two branches
of the tree, which is what the hold repair of clock tree synthesis is for. The
referred input minimum is looser than the absolute one by the insertion delay
of the reference register less 100 ps, which is 112 ps at BC and 212 ps at WC
in this unit (the register takes its clock at 211.6 and 312.1 ps). It is
tighter than before wherever the tree is faster than 100 ps.

The seven units that pass below (nd_codegen, nd_report_dma, nd_estimator,
nd_ingress, nd_noise, nd_scheduler and nd_verify) were laid out under the
absolute input delays and have not been laid out again. Their outputs and
their paths between registers are checked as they are now. At their inputs,
the hold check asked the data to arrive 141 ps after the ideal edge at both
corners, which is stricter than the referred check wherever their tree is
slower than 100 ps, so hold repair added buffers there that the referred check
does not need. Their input setup check allowed the insertion
delay of the capturing flop more than the referred check does, so their input
setup slack under the present constraint is not measured.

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
   * - ``make lint-ports``
     - Input-to-output paths of every unit laid out alone, against syn/port_paths.txt
   * - ``make gate-nd_regs``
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

Continuous integration
----------------------

``make ci`` is the test command that CI runs, through ``.ci/run``, which
installs what the checks need on a fresh machine, checks that every tool is on
the path and then runs ``make ci``.

Each target also runs alone. ``make ci`` puts lint, test, elab, formal and
coverage in one make schedule of ``CI_JOBS`` jobs, the number of cores by
default, and runs the mutants in a second make of ``CI_MUTANT_JOBS`` jobs (as
many by default). Each test area's simulators are built once, with assertions
and with line, branch and cover-point coverage, and shared by its tests. Every
test runs once, and its run gives both its result for ``make test`` and its
coverage data (build/cov/data) for ``make coverage``. Run alone, ``make coverage``
runs the tests it scores, those of the areas in ``COV_AREAS`` (every area by
default) less the exclusions of dv/cov/exclusions.txt. An area's simulators are
the variables ``<AREA>_SIM`` and ``<AREA>_<NAME>_SIM`` of its tests.mk, built with
the ``verilate`` function of the Makefile, and the tests first check that every
file two tests need is one of them. Every area build starts at once, the top
level first, except that the back-end and peak builds, whose compilers take 2
to 3 GB each, take turns. The top-level tests start longest first. The mutants
start once the top-level build is done and run at a lower priority, so they
take the cores that the other checks leave idle. The eqy proofs start first,
then the mutants of the units whose mutants take longest. Each mutant copy
builds its simulator without coverage and with one compile job, and ccache
shares the Verilator runtime and the bench C++ among the copies. A check that
fails, does not finish, or cannot find its tool fails ``make ci``. In CI on a fresh 8-core machine, with an empty HOME,
``.ci/run`` took 1,551 s at commit 62648b9, within the half hour that CI aims
at. With the nine report-path tests added to ``make test``, it took 1,570 s
(``make ci`` 1,562 s) at commit 9e13a15 in a clean clone with an empty HOME on
an 8-core machine here. With the earlier schedule, which chained the area builds behind the
top-level build, it took 2,055 s at commit adc75ac. At commit 596504d, in a
clean clone with an empty HOME and with ``CI_JOBS=6`` and ``CI_MUTANT_JOBS=4``
on a machine that was also running a unit layout and gate-level builds,
``make ci`` took 3,218 s. Lint, elab, formal and the mutants passed there, and
``top_renew_evict`` failed, because its first tombstone came from a preamble
still running at word R, which now ends as a running reject. The test was
changed to end that preamble in PTI and place one more word at its cell, and
``top_renew_evict`` and ``top_renew_scan`` pass. At commit 8014646, whose
RTL and tests are those of this release, ``.ci/run`` in a clean clone with an
empty HOME on this 8-core machine passed, with ``make ci`` taking 1,108 s:
211 of 211 tests, coverage 99.2 % of lines and 97.8 % of branches with 29
cover points, 4 of 4 proofs, and 27 mutants killed, 1 proved equivalent and 2
waived. A layout was finishing on the machine during the first minutes. At
commit b8a4f77, whose RTL and tests are those of this release, ``.ci/run``
in a clean clone with an empty HOME and ``CI_JOBS=4``, on a machine that was
also finishing a unit layout, passed in 1,668 s: 212 of 213 tests with
top_running_pair failing as a listed known failure, coverage 99.2 % of lines
and 97.8 % of branches, 4 of 4 proofs, and 27 mutants killed, 1 proved
equivalent and 2 waived. The RTL of those runs is that before the read
register of nd_sample_mem. On the release RTL, ``.ci/run`` passed in a clean
clone with an empty HOME and ``CI_JOBS=3``, on a machine that was also running
a unit layout and a second test run, in 2,844 s (``make ci`` 2,838 s): 226 of
227 tests with top_running_pair failing as a listed known failure, coverage
99.2 % of lines and 97.8 % of branches with 29 cover points, 4 of 4 proofs,
and 27 mutants killed, 1 proved equivalent and 2 waived. The clone was of a
commit that differs from f28e391 only in a line of syn/config.mk for
nd_verify, which no check of ``make ci`` reads. ``make test`` then passed
again at commit 3b3d4c1, after the refactor of the model's studies and word
statistics, with the same 226 of 227 tests.

Eleven top-level tests are left out of ``make test`` to keep CI near its time.
Run them with ``make run-top_<name>``: top_churn, top_renew_evict_long,
top_renew_scan and top_renew_scan_pass1 (3.0 million cycles, about 14 minutes
each), top_sidelobe_write (5.0 million cycles, about 9 minutes), top_slow_long
(N_W 2048 and 4096 at 1.28 Mcps and R 16 at the full CAPACITY, 8.6 million
cycles, about 32 minutes), top_stall_full, top_stop_full and top_reset_full
(0.26 to 0.55 million cycles, one to five minutes), and top_verify_load_aligned
and top_verify_load_commit (variants of top_verify_load). The times are from a
shared 8-core machine.

Run alone, ``make test``, ``make coverage``, ``make formal`` and ``make mutants`` take
``TEST_JOBS``, ``COV_JOBS``, ``FORMAL_JOBS`` and ``MUTANT_JOBS`` jobs. A test that runs
past ``TEST_TIMEOUT`` seconds (1,800 by default) counts as failed. The logs are
in build/logs, build/cov, build/formal and build/mutants, and build/ci keeps the
output of each check of the last ``make ci``.

Memories
--------

The flow refuses an unmapped memory of more than 4,096 bits. With
``ND_ASAP7_MACROS`` defined, the RAM wrappers tile every memory of 4,096 bits
or more onto the ASAP7 macros: nd_ram_sp onto fakeregfile_64x64 used as one
port where it has at most 64 rows, and otherwise onto fakeram7_256x256 in row
banks of up to 256 rows, and nd_ram_1r1w onto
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
     - 8 and 4 fakeregfile_64x64
   * - Controller dynamic and static state
     - 64 x 266 and 64 x 69
     - 7 fakeregfile_64x64
   * - Report memories of nd_report_dma (two)
     - 32 x 128 each
     - 6 fakeregfile_32x46

The 70 macros hold 2,347,648 bits, against the 2.5 Mbit limit. The first
whole-block synthesis below was run before the verification states moved from
three fakeram7_64x256 to twelve fakeregfile_64x64 (the same bits in less
area), so it contains 61 macros. It has no mocked memory.

Sample memory arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~

Each ring bank of nd_sample_mem has one port, shared by the ingress write,
the verification fetch of nd_verify and the search fetch of nd_search in that
order, one access a cycle. nd_smem_arb grants the two reads from the three
valid bits, and nd_rach_top places it between the requesters and the memory.
The memory picks the address of the access from the same valid bits in the
same order, and registers the grants into its read pipeline. A write is never
held and has no grant. A read that is not granted makes no access, and its
requester holds it unchanged until it is granted.

.. list-table::
   :header-rows: 1

   * - i_wr_valid
     - i_vreq_valid
     - i_sreq_valid
     - o_vgnt
     - o_sgnt
     - Access
   * - 1
     - any
     - any
     - 0
     - 0
     - Ingress write
   * - 0
     - 1
     - any
     - 1
     - 0
     - Verification read
   * - 0
     - 0
     - 1
     - 0
     - 1
     - Search read
   * - 0
     - 0
     - 0
     - 0
     - 0
     - None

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
     - Read word, source and tag, valid three cycles after the grant, from flops

The grants are top-level glue because no laid-out unit can hold them. A unit
is laid out alone under syn/constraints.sdc, whose input delays are referred
to a register clock pin while its output delays stay absolute, so a path from
an input port to an output port with no flop between keeps only about 23 ps at
WC (under Layouts with the separate hold uncertainty). Formed inside
nd_sample_mem, the grants were such a path and failed setup in its 12-bank
layout. A registered grant would have changed the request protocol of
nd_search and nd_verify, whose layouts stand. The arbiter's two gates lie
between the request and write outputs of nd_search, nd_verify and nd_ingress
and the grant inputs of the three units, so only the whole-block synthesis
(``make synth``) times them, with no negative slack at commit 8d668f5. The
assertions of nd_sample_mem check that each grant comes with its request and
no request above it, and that every read the table serves is granted.

The figures below are from ``scripts/orfs.sh synth nd_sample_mem`` at the
slow corner, at the full 33 banks and with ``VERILOG_TOP_PARAMS="BANKS 12"``
at the layout size, at commit 4927990 (grants formed in the unit) and at
commit e66ff06 (grants as inputs). On both netlists of e66ff06, OpenSTA
``report_checks -from [all_inputs] -to [all_outputs]`` finds no path, with
``-unconstrained`` as well.

.. list-table::
   :header-rows: 1

   * - nd_sample_mem alone
     - 33 banks, 4927990
     - 33 banks, e66ff06
     - 12 banks, 4927990
     - 12 banks, e66ff06
   * - Cells
     - 6,581
     - 6,668
     - 2,865
     - 2,843
   * - Flops
     - 351
     - 351
     - 309
     - 309
   * - Area (um2)
     - 91,704.9
     - 91,712.9
     - 33,438.4
     - 33,437.0
   * - Worst slack at WC (ps)
     - +268.7, at ``o_sgnt``
     - +770.0, from the write port to a bank enable
     - +291.9, at ``o_vgnt``
     - +915.6, from the verification request to a bank enable

Synthesis
---------

The whole block was last synthesized with ``make synth`` on a copy of commit
f2c030d, whose RTL is that of the release, with two threads on a machine
shared with two unit layouts and simulations. Yosys and the timing took 42
min and 3.8 GB. Its figures and its split by unit are in the first two tables
below. The run before it, at commit 8d668f5 (the RTL without the read
register of nd_sample_mem), also had no negative slack at WC, with 776,028
cells, and its other figures were not recorded. The later tables are those of
the run at commit 6d304a0, whose RTL differs from the release in nd_pkg,
nd_controller, nd_verify, nd_regs and nd_sample_mem. The RTL of 6d304a0
differs from that of commit e48626a, which has the comparison of an ending
with the near-far values and the registered ring access of nd_sample_mem,
only in two comments, and the run gave the same netlist figures as the run at
e48626a.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result at f2c030d
   * - Cells
     - 776,113, of which 110,894 are flops
   * - Area
     - 202,170 um2
   * - Macros
     - 70 (33 fakeram7_256x256, 12 fakeregfile_128x64, 19 fakeregfile_64x64,
       6 fakeregfile_32x46)
   * - Worst slack at WC
     - +214.1 ps, at ``pslverr_r`` of nd_regs
   * - Failing endpoints
     - None

.. list-table:: Cells, area and worst slack of each unit at f2c030d
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Worst slack at WC (ps)
   * - nd_sample_mem
     - 7,331
     - 617
     - 91,839.9
     - +1,106.1
   * - nd_controller
     - 186,257
     - 25,417
     - 25,993.6
     - +421.0
   * - nd_verify
     - 124,619
     - 15,857
     - 18,741.5
     - +345.7
   * - nd_search
     - 133,221
     - 20,781
     - 17,689.2
     - +1,178.6
   * - nd_peak
     - 92,780
     - 13,125
     - 12,148.6
     - +346.7
   * - nd_scheduler
     - 61,828
     - 8,396
     - 8,224.2
     - +341.3
   * - nd_fht_dpdi
     - 27,213
     - 3,530
     - 7,046.2
     - +449.3
   * - nd_ingress
     - 48,618
     - 8,141
     - 6,676.6
     - +363.3
   * - nd_regs
     - 45,544
     - 7,115
     - 6,313.7
     - +214.1
   * - nd_noise
     - 29,449
     - 4,911
     - 4,317.0
     - +345.9
   * - nd_estimator
     - 12,273
     - 1,385
     - 1,608.0
     - +347.5
   * - nd_report_dma
     - 2,364
     - 318
     - 812.9
     - +326.2
   * - nd_codegen
     - 4,593
     - 1,301
     - 757.2
     - +1,727.2

nd_sample_mem now owns its bank select, whose cells ended in the registers of
nd_search and nd_verify while the read data left the unit without a flop, so
it has 7,331 cells here against 1,208 at 6d304a0, and nd_search 133,221
against 151,766. In every run every memory is mapped to the macros and nothing
is mocked. Timing is for the slow corner on the synthesized netlist, with
ideal clocks and without the buffering that placement adds. Yosys and the
timing took 58 min and 3.75 GB at 6d304a0 (1 h 35 min and 3.8 GB at
e48626a), on a machine shared with a unit layout and simulations.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result at 6d304a0 and e48626a
   * - Cells
     - 783,351, of which 110,474 are flops
   * - Area
     - 202,319 um2
   * - Macros
     - 70 (33 fakeram7_256x256, 12 fakeregfile_128x64, 19 fakeregfile_64x64,
       6 fakeregfile_32x46)
   * - Worst slack at WC
     - +181.5 ps, at ``u7_cpre_r`` of nd_noise
   * - Failing endpoints
     - None

The netlist is flat, so the figures of each unit are taken from it by name.
The worst slack comes from timing.txt. For the cells and area, every cell is
given the unit of the nearest named register or macro in its fanout (or, for
the few cells that only drive ports, in its fanin). ``make synth`` writes this
split to unit_split.txt with scripts/unit_split.py, and 23 cells (1.6 um2, tie
cells and port buffers) belong to no unit. At these commits the bank
multiplexer of nd_sample_mem drove the read data without a flop, so its cells
went to the registers of nd_search and nd_verify that take the data, which is why
nd_sample_mem shows 1,208 cells where it had 19,288 at commit 0a4f130, and
nd_search 151,766 where it had 133,380.

.. list-table:: Cells, area and worst slack of each unit at 6d304a0 and e48626a
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (ps)
     - Endpoint of the worst path
   * - nd_noise
     - 29,464
     - 4,911
     - 4,324
     - +181.5
     - ``u7_cpre_r``
   * - nd_scheduler
     - 62,082
     - 8,396
     - 8,235
     - +187.7
     - ``u_search.job_epoch``
   * - nd_peak
     - 89,405
     - 13,125
     - 11,892
     - +218.7
     - ``u_rules.s2_thr_ok_r``
   * - nd_verify
     - 123,033
     - 15,789
     - 18,565
     - +250.6
     - ``u_dispatch.s1_first_r``
   * - nd_fht_dpdi
     - 27,198
     - 3,530
     - 7,042
     - +260.7
     - ``u_dpdi.acc_sum_im_r``
   * - nd_regs
     - 45,930
     - 7,115
     - 6,317
     - +270.4
     - ``pslverr_r``
   * - nd_estimator
     - 11,901
     - 1,385
     - 1,564
     - +304.0
     - ``u_cordic_first.o_x``
   * - nd_controller
     - 185,650
     - 25,352
     - 25,900
     - +330.3
     - ``u_tombs.scan3_late_r``
   * - nd_report_dma
     - 2,357
     - 318
     - 811
     - +399.9
     - ``unread_r``
   * - nd_ingress
     - 48,753
     - 8,141
     - 6,687
     - +541.0
     - ``level_stage_r``
   * - nd_sample_mem
     - 1,208
     - 330
     - 91,012
     - +1,089.5
     - ``bank_en_r``
   * - nd_search
     - 151,766
     - 20,781
     - 19,212
     - +1,157.9
     - ``g_lane[5].u_lane.acc_r``
   * - nd_codegen
     - 4,581
     - 1,301
     - 756
     - +1,714.7
     - ``o_table``

The run before it, at commit 0a4f130, gave 780,746 cells, 110,362 flops and
201,965 um2 with no negative slack (worst +162.2 ps, at the address of a ring
bank macro of nd_sample_mem).

A run at commit d06a627, before the round-robin mask of nd_vdispatch, gave
720,754 cells and 194,303 um2 with no negative slack (worst +141.6 ps on the
same path), in 1 h 59 min.

The ports of the block have +1,086.8 ps or more. Earlier whole-block runs are
summarized under Timing fixes.

Of the five largest units, the rings of nd_sample_mem are at the envelope
(2,162,688 bits for the 2,121,728 that sixteen carriers of 2·4096 + 96 chips
need), and so are the search accumulators (48 lanes × 16 phases × two 10-bit
sums, the width that 32 chips at level 15 need at M = 512). The controller
items are under Area cuts below. nd_verify keeps about 4,900 flops of
per-context dispatch state (next chip, blocks left, hypothesis, key and the two
minimum positions) beside the context-state RAM. nd_peak holds the statistics
of two jobs at 32 bits (3,072 flops of history and 2,752 of candidate lists),
which is what the one-deep pre-emption of a search job needs.

Area cuts
~~~~~~~~~

Two structures of nd_controller were cut after the run above, with no change
at its ports. Synthesized alone with ``scripts/orfs.sh synth nd_controller``,
the unit went from 142,701 cells, 21,307 flops and 20,716 um2 to 137,062
cells, 19,599 flops and 19,753 um2, with no negative slack at WC (worst
+370.7 ps).

* The timeout deadlines are stored in 28 bits instead of 34. The longest
  timeout is 17 × 4096 chips at 65,535 cycles a chip (CAPACITY has no refused
  range), about 4.6·10⁹ cycles, so the timer itself must stay 34 bits for a
  wrap-safe compare. The scan compares context i only in cycles whose low six
  bits are i + 1, so each deadline is rounded up to such a cycle and stored
  without those six bits.
* The tombstone placement order is a 64-slot queue of entry numbers (704
  flops) that closes one gap a cycle, in place of a 2,016-flop age matrix.
  When every entry is valid the queue has no gap, so its head is the
  earliest-placed entry, as before.

The controller still keeps each context's last Cpre statistic both as read
and scaled by SIDELOBE (2 × 64 × 32 flops). The convergence check compares a
word with every live neighbour in one cycle, so forming the scaled value there
would take 64 multipliers of 32 × 8 bits, about eight times the area of the
flops it saves.

At commit 14b4fc0, which holds the area cuts and the placed pulse of the peak
manager, nd_controller synthesized alone with ``scripts/orfs.sh synth`` had
138,810 cells and 19,868 um2 (worst +162.3 ps at WC, at the new
``o_tomb_placed`` output) and nd_peak 74,900 cells and 9,870 um2
(+429.1 ps).

nd_verify reads the segment-start table once, at the output of its run RAM,
and gives every lane a row that already holds the code state of the block's
first chip. Each of the eight lanes had its own 32-entry select of 39 bits
before. Synthesized alone with ``scripts/orfs.sh synth nd_verify`` at commit
9046a12, which also holds the chip-matched lanes, the unit has 124,956 cells
and 18,707 um2, with no negative slack at WC (worst +573.6 ps).

Every stage must hold one multiply, or one add or compare wider than 16 bits.
The coarse netlist of an earlier snapshot (Yosys after ``proc``, ``opt`` and
``wreduce``) was searched for register-to-register paths through two such
operators. A comparison with zero is the sign bit of a subtraction and was not
counted. The paths found are listed below. No path holds a multiply followed
by a wide add. ``make wide-paths`` (scripts/wide_paths.py) repeats the search
on the whole block, from register outputs only: at commit 6d304a0, as at
commit e48626a, which has the comparison before an ending and the registered
ring access, it found no register-to-register path through two such operators
among the 39,798 cells of the coarse netlist (0a4f130, feb683e and ce53ec4 gave
the same). The paths listed below
are those of the earlier snapshot, one of which started at an input port.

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

The two latest changes, in nd_ingress and nd_vdispatch, are in the run above.

* nd_ingress flagged a commit that could apply with an AND of the pending commit
  and the restart from nd_regs, so a unit layout saw an input-to-output path
  through the 940 ps port delays on both sides, at -108 ps in synthesis. The
  ingress now flags only where a commit may apply (``o_commit_ready``), from
  its own registers, and nd_regs masks it with its own pending commit and
  restart. The block behaves as before, cycle for cycle. nd_ingress at its
  layout size (``CARRIERS 9``) has 31,751 cells and +297.3 ps at WC.
* A caught-up pick of nd_vdispatch made in the cycle after another used the
  round-robin pointer from before that pick. The mask now starts after the pick
  in flight when it will fire, from two compares against constants and a mux.
  Synthesized alone at full size (commit e1b3f78), nd_verify has 126,904 cells
  and +624.8 ps at WC, and the round-robin pick has +1,094.7 ps.

nd_sample_mem synthesized alone had 132 failing endpoints, which were address
bits 2, 3, 4 and 6 of all 33 ring macros. Each path ran from a request port,
after its 940 ps input delay, through the global-word add and the arbiter to
one cell that drives the same address bit of every macro. That cell alone took
1,086 ps, because nothing buffers the fanout before placement. Inside the block
the same paths start at flops and had +162.2 ps. The decoded access (the 33 bank
enables, the write enable, the row and the write data) is now registered ahead
of the macros, so the macros read and write one cycle after the request. The
read data then goes from the macros through the bank multiplexer to ``o_rd``
without a flop, while its valid bit, source and tag still leave flops. The
grants, the read latency of two cycles and the order of reads and writes at the
ports are unchanged. The figures below are from ``scripts/orfs.sh synth
nd_sample_mem`` at the slow corner, before the change at commit df7de67 and
after it at commit e3bd01e.

.. list-table::
   :header-rows: 1

   * - nd_sample_mem alone
     - Before
     - After
   * - Cells
     - 19,007
     - 19,021
   * - Flops
     - 282
     - 330
   * - Area (um2)
     - 92,479.7
     - 92,494.7
   * - Worst slack (ps)
     - -127.5, at a macro address (132 failing)
     - +303.3, from the request ports to ``o_sgnt``
   * - Worst slack at a macro pin (ps)
     - -127.5
     - +1,882.1
   * - Worst slack at the read data of ``o_rd`` (ps)
     - +1,262.0
     - +801.3

The first layout of nd_sample_mem at 12 banks (commit a9abfc8) then failed
setup at WC after clock tree synthesis, on the read data at ``o_rd``. The bank
number left ``rd_bank_r`` at 529 ps (396 ps of clock insertion and the
clock-to-Q), went through six buffers to the 256 data bits and through a mux
tree of five cells, and arrived 77.7 ps after the 940 ps output delay allowed
(71 endpoints). From the macros, whose clock arrives at 557 ps, the data was
11.3 ps late. The read data is now an AND-OR of the macro outputs with a
registered copy of the one-hot bank enables (``rd_sel_r``), which selects the
same bank with the same latency. The unit fell to 6,581 cells at 33 banks and
2,865 at 12 (``scripts/orfs.sh synth nd_sample_mem``, commit e77e112). This
change is in the whole-block run at commit 8d668f5, but not in those at
6d304a0 and e48626a.

The 12-bank layout with the AND-OR still missed setup at WC after its global
route, by 39.2 ps on ``o_rd`` (under Layouts with the referred input delays).
The select register sits near the middle of a 332 um by 203 um die of macros,
and the word crossed it to an absolute output delay. The selected word is now
registered at the port (``out_r``), so ``o_rd`` leaves flops and the path from
the macros through the AND-OR ends inside the unit with the whole period. The
read latency is three cycles from the grant. nd_search and nd_verify match
their reads by source and tag, so neither unit changed. Each verification
block waits one more cycle for its ring words, which adds about one cycle to
the lane cycles per block.

An earlier whole-block run had failing paths from the fetch pointer of
nd_verify to the ring macro addresses. They were fixed by registering the fetch
arbiter's pick a cycle ahead in nd_vfetch, so that the ring address leaves a
flop. The whole block was then synthesized again with ``scripts/orfs.sh synth`` at commit
77d8e04 (``NUM_CORES=2``): 718,246 cells and 194,950 um2, with no negative slack
at WC. The worst path is +259.7 ps in nd_sample_mem, from the registered pick
(``u_fetch.pick_r``) to the macro addresses, and every other unit has +393 ps
or more. The later changes to the controller, the peak manager, the noise
estimator, the estimator and the report DMA were each synthesized alone
(``scripts/orfs.sh synth <unit>``), with no negative slack.

A third whole-block run (``make synth``, ``NUM_CORES=2``) at commit 26ee086,
which holds those unit changes except the last displacement rule of the
controller and the restart fix of nd_noise and nd_peak, gave 735,957 cells and
195,346 um2 with 70 macros, and no negative slack at WC. Its worst unit slacks
are +180.6 ps in nd_sample_mem (at the macro addresses), +186.8 ps in nd_regs,
+363.4 ps in nd_controller and at least +398.9 ps in every other unit. The
final controller was synthesized alone (the table below), and the restart fix
of nd_noise and nd_peak has not been synthesized.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - Cells
     - Area (um2)
     - Worst slack (ps)
   * - nd_controller
     - Not recorded
     - 20,716
     - +476.7
   * - nd_peak
     - Not recorded
     - 9,872
     - +418
   * - nd_noise
     - Not recorded
     - 3,889
     - +168
   * - nd_report_dma
     - 2,799
     - 856.1
     - +351.8
   * - nd_estimator
     - 11,526
     - 1,503.2
     - +812.6
   * - nd_regs
     - 46,095
     - 6,137.8
     - +534.5
   * - nd_scheduler
     - 65,529
     - 8,637
     - +580.5
   * - nd_verify
     - 135,401
     - 19,534
     - +569.8

The nd_regs figure was taken before its counter change was withdrawn, so the
unit as committed is slightly larger. The earlier fixes below came from a
first whole-block run made with mocked memories.

The failing paths of a first whole-block run, made with mocked memories, were
fixed in the RTL and each unit was synthesized again on its own
(``scripts/orfs.sh synth <unit>`` with mocked memories over 7,000 bits, slow
corner, 2,350 ps).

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

The whole block is far past the cell limit, so ``make pnr`` lays it out unit
by unit, each unit as its own top with the shared configuration and
constraints. A unit of more than 60,000 cells after synthesis
(``ND_MAX_CELLS``) is refused before floorplanning. Eight units are
laid out at a reduced size, set by their count parameters from
syn/layout_sizes.txt, which scripts/orfs.sh passes to Yosys as
``VERILOG_TOP_PARAMS``. ``make lint`` checks every unit at that size. A reduced
unit keeps the full width of the carrier, context and lane numbers on its
ports and uses only their low bits, and it is meant for layout only. nd_ingress
folds the carrier numbers above its size onto the lower ones, so its size need
not be a power of two.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters of the layout
     - Cells after synthesis, full size and reduced
   * - nd_controller
     - ``CONTEXTS 2 TOMBSTONES 2 CARRIERS 2``
     - 185,969 and 31,163
   * - nd_search
     - ``LANES 6``
     - 133,656 and 22,485
   * - nd_scheduler
     - ``CARRIERS 8``
     - 67,031 and 35,793
   * - nd_peak
     - ``CANDIDATES 2 CONTEXTS 2 TOMBSTONES 2 STAT_LANES 2``
     - 74,788 and 36,281
   * - nd_verify
     - ``LANES 2 CONTEXTS 2 CARRIERS 2 STATE_ROWS 64``
     - 124,956 and 35,687
   * - nd_ingress
     - ``CARRIERS 9``
     - 49,235 and 31,719
   * - nd_regs
     - ``CARRIERS 4``
     - 55,544 and 19,939
   * - nd_sample_mem
     - ``BANKS 12``
     - 6,581 and 2,865 (33 and 12 ring macros)

The cells were counted with ``scripts/orfs.sh synth <unit>``, the reduced size
with its parameters in ``VERILOG_TOP_PARAMS``. nd_verify needs two counts
beside its lanes and contexts. Its ring pins and the carrier selects of its
dispatcher and fetch serve ``CARRIERS`` carriers, 16 at full size. Its run and
DPDI RAMs keep ``STATE_ROWS`` rows, so that at two contexts they still map to
the twelve fakeregfile_64x64 of the full size instead of becoming about 2,200
flops. Both figures of nd_verify are from commit 9046a12, and the reduced one
has no negative slack at WC (worst +726.7 ps). With ``LANES 2 CONTEXTS 2``
alone it had 60,061 cells at commit 65d158a. nd_ingress is past the 40,000 cells or so that route in an
hour, so its open ring words, AGC, slot timing and write positions are laid
out for nine carriers (27,139 cells at ``CARRIERS 8``, 36,611 at ``CARRIERS
10``).

The reduced figures of nd_search and nd_peak are from commit 0595055, and
their full-size figures from earlier runs. nd_search had 17,162 cells at
``LANES 4``. Six lanes keep the sample and code lines, the feed, the lane
accumulators, the offer merge and the pass control at full width. They hold
no lane above 31, whose only difference is that its valid bit also needs a
pass wider than M = 128. nd_peak is at the smallest size that its size check
allows (two candidates, two contexts and two tombstones, two statistic lanes),
and it stays above 36,000 cells because much of it does not depend on these
counts, for example the near-far state and threshold select of each of the 16
carriers and the two job states. It
had 40,325 cells at ``CANDIDATES 4 CONTEXTS 4 TOMBSTONES 4`` and 47,182 at
``CANDIDATES 8 CONTEXTS 4 TOMBSTONES 4``, both with two statistic lanes.

nd_regs keeps ``CARRIERS`` sets of its carrier registers (the shadowed and
active configuration, the pending and restart flags and the seven event
counters) and indexes them by the low bits of the carrier number, so the count
must be a power of two. Its address map, the unit status that it reads back and
its admission check still serve 16 carriers. With the default of 16 the
synthesized netlist is that of the unit before the parameter, apart from
source-line attributes, with the same 55,544 cells and +455.0 ps at WC (commit
5b7bd47). Four carriers give 19,939 cells and +630.5 ps.
The reduced nd_regs is laid out at 15 % utilization (syn/config.mk), because
at 40 % its 2,505 um2 of cells would give a die edge of about 330 um, which
holds about 3,400 of its 4,258 pins. nd_fht_dpdi has no count parameter and is
laid out at full size, at 30 % utilization and a placement density of 0.45, to
ease its detailed route.

The mask that drops a tombstone hit placed anew after the ownership scan read
it brings nd_peak at its layout size from 39,485 to 40,041 cells, with no
negative slack at WC.

At commit 6d304a0 the near-far rules have grown the two units past these
figures at their layout sizes: nd_controller had 48,613 cells at ``CONTEXTS 4
TOMBSTONES 4`` and nd_peak 50,276 (``scripts/orfs.sh pnr``, cells after
synthesis), past the 40,000 or so that route in about an hour.

nd_controller now has a carrier count beside its contexts and tombstones. Its
configuration, threshold, write-position, restart and live-level ports are
per carrier and took 4,768 of its 6,065 pins at 4 contexts and 4 tombstones.
A build with fewer carriers (``CARRIERS``) folds the carrier numbers above its
size onto the lower ones at the top of the unit, so the carrier selects inside
keep their 16 entries and the default of 16 connects the ports straight
through. At ``CONTEXTS 2 TOMBSTONES 2 CARRIERS 2`` the unit has 31,163 cells
and 1,803 pins after synthesis at commit a9abfc8, which holds the running
reject, with no negative slack at WC (worst +628.1 ps). It had 30,789 cells
before the running reject (commit 4b0eb24). This is the smallest size that the
counts give. The five word stages carry the word, the context records and the
thresholds at full width whatever the counts, and hold 13,565 of the cells
(split by scripts/unit_split.py). With 16 carriers the unit had 40,788 cells at 2
contexts and 2 tombstones, and at ``CONTEXTS 4 TOMBSTONES 4 CARRIERS 4`` it has
40,633.

nd_sample_mem is laid out at 12 of its 33 ring banks (``BANKS``). The
global-word add, the arbiter, the registered bank decode and the bank
multiplexer stay at full width, and the carrier regions above the twelfth bank
are dropped. An access there enables no bank and reads zero, so this size is
meant for layout only. The parameter alone left the full size as it was
(19,021 cells, 92,494.7 um2 and +303.3 ps at commit ee80d26, as at e3bd01e).
The read data is now selected by an AND-OR on a registered copy of the
one-hot bank enables (commit e77e112, under Timing fixes), and the unit has
6,581 cells and 91,704.9 um2 at 33 banks and 2,865 cells at 12, with no
negative slack at WC (worst +268.7 ps and +291.9 ps, both at a grant output).
The grant outputs have since left the unit (under Sample memory arbitration).

Layouts with the separate hold uncertainty
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts below were run with the constraints of now, 20 ps of hold
uncertainty and a 20 ps hold margin in the global-route pass, one large
layout at a time beside one small one, on a machine that was also running the
simulations. The hold buffers are those that repair inserted at clock tree
synthesis and in the global-route pass.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells after synthesis
     - Hold buffers, CTS and GRT
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Result
   * - nd_codegen
     - 39b6bdb
     - 4,545
     - 0 and 2
     - 0
     - +848.7
     - +45.2
     - +1,146.2
     - +9.5
     - Passed
   * - nd_report_dma
     - 39b6bdb
     - 2,799
     - 769 and 189
     - 0
     - +169.3
     - +24.8
     - +371.7
     - +16.8
     - Passed
   * - nd_estimator
     - 241a036
     - 13,562
     - 522 and 31
     - 0
     - +240.5
     - +34.5
     - +333.0
     - +23.0
     - Passed
   * - nd_ingress
     - d06a627
     - 31,751
     - 1,222 and 441
     - 0
     - +277.5
     - +52.9
     - +362.3
     - +14.4
     - Passed
   * - nd_noise
     - f3fef7e
     - 30,287
     - 1,260 and 674
     - 0
     - +93.0
     - +52.5
     - +803.2
     - +17.0
     - Passed
   * - nd_scheduler
     - e48626a (the unit's RTL is unchanged since 184e652)
     - 35,951 at ``CARRIERS`` 8
     - 1,576 and 93
     - 0
     - +80.4
     - +53.1
     - +1,032.2
     - +17.7
     - Passed
   * - nd_verify
     - 6d304a0
     - 35,976 at ``LANES 2 CONTEXTS 2 CARRIERS 2 STATE_ROWS 64``
     - 5,145 and 911
     - 0
     - +415.2
     - +51.9
     - +868.5
     - +11.9
     - Passed

With 50 ps of hold uncertainty and a 30 ps margin, nd_codegen took 2,123 hold
buffers. The RTL of nd_estimator has not changed since commit 241a036. Its
detailed route went on from the database of an earlier run after the global route and took
1 h 59 min and 4.6 GB with two threads, through five passes (2,913, 280, 161,
13 and 0 violations). nd_ingress, laid out at its reduced size with the
registered commit flag, took 2 h 21 min with four threads and at most 10.8 GB,
and its detailed route five passes (7,924, 864, 455, 8 and 0 violations).
nd_noise, whose RTL has not changed since commit d06a627, took 1 h 49 min
with six threads and at most 11.5 GB on a machine that was also running the
simulations, and its detailed route went from 7,187 violations after the first
pass to 0. nd_scheduler, at its reduced size of 8 carriers, took 2 h 3 min
with five threads and at most 12.2 GB on a machine that was also running the
simulations and a synthesis. Its detailed route went through seven passes
(9,986, 1,357, 957, 26, 2, 2 and 0 violations), and the layout holds 36,898
cells in 5,001 um2 (42 % utilization).
nd_verify, at its reduced size, took 1 h 57 min with six threads on a machine
that was also running a whole-block synthesis and the simulations. Its detailed
route took 1 h 2 min and at most 15.3 GB, the most of any unit so far, through
eight passes (11,501, 1,952, 1,258, 54, 12, 1, 1 and 0 violations), and the
layout holds 8,295 um2 at 44 % utilization.

The other units have no finished layout with these constraints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Where it stopped
   * - nd_fht_dpdi
     - f3fef7e (the unit's RTL is unchanged since 39b6bdb)
     - 29,518 cells after synthesis. Clock tree synthesis inserted 1,658 hold
       buffers and the global route 987. The detailed route ended its first
       pass with 7,194 violations after 48 minutes with six threads (11.8 GB
       at most), and was stopped in its second pass to leave the machine to
       the CI run. An earlier run stopped at the same point. The layout at
       30 % utilization and a placement density of 0.45 passed (under Layouts
       with the referred input delays).
   * - nd_regs
     - 959359c
     - 19,939 cells after synthesis at ``CARRIERS 4``, 15 % utilization. It passed later (under Layouts with the referred input
       delays).
   * - nd_controller
     - 6d304a0
     - 48,613 cells after synthesis at ``CONTEXTS 4 TOMBSTONES 4``. The pin
       placer stopped the layout (PPL-0024), because at 40 % utilization the
       die edge held 5,524 places for the 6,065 pins. The unit is now laid out
       at ``CONTEXTS 2 TOMBSTONES 2 CARRIERS 2`` (31,163 cells and 1,803 pins
       after synthesis at commit a9abfc8, which holds the running reject) at
       the shared 40 % utilization. That layout passed later (under Layouts with the referred input
       delays).
   * - nd_peak
     - 6d304a0
     - 50,276 cells after synthesis at ``CANDIDATES 8 CONTEXTS 16 TOMBSTONES
       16 STAT_LANES 2``. Clock tree synthesis found 670 endpoints with hold
       violations (worst -128.1 ps), and its repair had inserted 1,108 hold
       buffers when the layout was stopped to leave the machine to the CI
       run. The experiment under Constraints traces such
       failures to the absolute input delays. The layout with the referred
       input delays is under Layouts with the referred input delays.
   * - nd_sample_mem
     - a9abfc8, with the input delays referred to a register clock pin
       (commit 50bc730)
     - 7,012 cells after synthesis at ``BANKS 12``. Clock tree synthesis
       inserted 2,454 hold buffers and the global route 1,456, and the global
       route ended with no overflow. On global-route parasitics, setup was
       -75.1 ps at WC (total -570.7 ps) and +90.2 ps at BC, and hold +61.7 ps
       at WC and +11.4 ps at BC. The detailed route reached 20 % of its first
       pass with no violation in 8.6 minutes and 10.5 GB. It was then stopped
       to leave memory to another layout, and the kernel ended it out of
       memory at 12.2 GB, so there are no router violation or unrouted net
       figures. The run took 39 min 35 s with ``NUM_CORES=3`` and at most
       12.2 GB (``/usr/bin/time -v``), and was not run again in the time
       left. The failing paths are described below the table.
   * - nd_sample_mem
     - f3fef7e (the unit's RTL is unchanged since 3db772c)
     - Placed from syn/sample_mem_macros.tcl (19,007 cells after synthesis). The
       global route removed every overflow by the 19th of its 30 extra passes and
       ended with no overflow in 56 minutes. The repair of the design on its
       parasitics that follows it had reached 26,000 of 54,919 nets after 3 h of
       the layout with two threads, and was stopped to leave memory to the CI
       run. This is the RTL before the ring access was registered ahead of the
       macros (commit e3bd01e).

The 12-bank layout of nd_sample_mem failed setup at WC on two kinds of path.
The grants (``o_vgnt`` and ``o_sgnt``) are formed in the cycle of the request
from the valid bits of the requests and the write, so they run from input
port to output port. With 940 ps of input delay after a register clock pin,
which the clock reached 397 ps after its edge at WC, and 940 ps of output
delay, such a path has 23 ps. Its input and output buffers alone took about
43 ps, and the path had -75.1 ps. The grants are now formed outside the unit
(under Sample memory arbitration), so the unit has no such path. The read data at ``o_rd`` was up to 77.7 ps late after clock
tree synthesis and 30.6 ps after the global route. Commit e77e112 replaces the
mux on those paths with the one-hot select described under Timing fixes. The
12-bank layout of that RTL (commit 37303e9) is under Layouts with the referred
input delays.

Layouts with the referred input delays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The layouts below were run with the input delays referred to a register clock
pin (commit 50bc730) and the sizes of syn/layout_sizes.txt at commit 531ddef,
whose RTL is that of commit 0595055. Each was run with ``NUM_CORES=3
scripts/orfs.sh pnr <unit>``, the step that ``make pnr`` takes for each unit,
on a copy of that commit (``ND_SRC``), on a machine that was also running
other layouts, syntheses and simulations. The hold buffers are those that
repair inserted at clock tree synthesis and in the global-route pass, and the
cells after layout leave out fill cells.

.. list-table::
   :header-rows: 1

   * - Figure
     - nd_search at ``LANES 6``
     - nd_peak at ``CANDIDATES 2 CONTEXTS 2 TOMBSTONES 2 STAT_LANES 2``
   * - Cells after synthesis and after layout
     - 22,485 and 22,995
     - 36,281 and 38,508
   * - Hold buffers, CTS and GRT
     - 0 and 0 (no hold violation found in either pass)
     - 5 and 742
   * - Router violations
     - 0 (5,193, 609, 341, 5 and 0 after the five passes)
     - 0 (8,213, 786, 462, 6, 3, 3 and 0 after the seven passes)
   * - Unrouted nets
     - 0
     - 0
   * - Setup and hold at WC (ps)
     - +441.9 and +41.6
     - +142.0 and +25.6
   * - Setup and hold at BC (ps)
     - +879.6 and +19.6
     - +805.6 and +15.9
   * - Run time and peak memory
     - 1 h 29 min, 8.3 GB (detailed route)
     - 2 h 45 min, 12.1 GB (detailed route, which was stopped for 24 min to free memory)
   * - Result
     - Passed
     - Passed

nd_search holds 3,117 um2 at 41 % utilization, with 309 clock buffers, 107
clock inverters, 952 buffers of the timing repair and 1,130 tap cells.

nd_peak holds 5,344 um2 at 42 % utilization, with 512 clock buffers, 162 clock
inverters, 3,064 buffers of the timing repair and 1,668 tap cells. Clock tree
synthesis found 5 endpoints with hold violations, against 670 in the earlier
layout at 50,276 cells with the absolute input delays. The 734 endpoints of the
global-route pass were paths between registers of the rule pipeline and
directly registered inputs that were below its 20 ps margin.

The layouts below were run the same way on copies of commit 4927990 (nd_report_dma,
nd_regs, nd_controller), 4eb1a4e (nd_codegen) and 37303e9 (nd_fht_dpdi and
nd_sample_mem), whose RTL of these units is that of the present release. nd_codegen
and nd_report_dma ran with ``NUM_CORES=2``, the others with three threads, and
nd_fht_dpdi with two threads for its detailed route, which went on from its global
route. nd_report_dma, nd_regs and nd_controller were laid out before
syn/constraints.sdc set the paths from ``i_rst_n`` to outputs false, so their
routed databases were timed again with that exception added (the same
``load_design`` and ``read_spef`` as syn/route_timing.tcl), and the table gives
both figures where they differ. The setup figure of nd_regs as run was the reset
mask of ``o_apb_pready`` (+66.9 ps).

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Cells after synthesis and after layout
     - Hold buffers, CTS and GRT
     - Router violations after each pass
     - WC setup and hold (ps)
     - BC setup and hold (ps)
     - Run time and peak memory
   * - nd_report_dma, full size
     - 2,799 and 5,109
     - 872 and 225
     - 928, 140, 59, 2, 2, 2, 0
     - +168.1 and +30.8 (+162.7 as run)
     - +798.0 and +9.8 (+293.9 as run)
     - 40 min, 2.3 GB
   * - nd_codegen, full size
     - 4,545 and 6,009
     - 0 and 0
     - 1,035, 78, 7, 0
     - +710.6 and +40.7
     - +1,074.3 and +9.8
     - 46 min, 2.5 GB
   * - nd_regs, ``CARRIERS 4``, 15 % utilization
     - 19,939 and 22,799
     - 0 and 0
     - 4,903, 515, 250, 0
     - +243.3 and +81.4 (+66.9 as run)
     - +771.2 and +31.4 (+204.2 as run)
     - 1 h 58 min, 10.7 GB
   * - nd_controller, ``CONTEXTS 2 TOMBSTONES 2 CARRIERS 2``
     - 30,899 and 35,385
     - 7 and 2,192
     - 5,632, 460, 206, 5, 1, 1, 0
     - +419.1 and +17.2
     - +917.8 and +15.6
     - 2 h 17 min, 11.4 GB
   * - nd_fht_dpdi, full size, 30 % utilization
     - 29,518 and 33,912
     - 948 and 629
     - 6,562, 679, 277, 4, 0
     - +458.3 and +37.4
     - +945.5 and +13.5
     - 49 min for the detailed route and report, 12.9 GB

Every one of these layouts has no unrouted net and passed ``scripts/orfs.sh
pnr``. The cells after layout leave out fill cells.

nd_sample_mem at ``BANKS 12`` (2,843 cells after synthesis, with the grants
taken by nd_smem_arb) went through placement, clock tree synthesis (1,299 hold
buffers) and the global route (76 more, no overflow) in 1 h 16 min and at most
1.3 GB with two threads. On global-route parasitics it had -39.2 ps of setup at
WC (total -132.4 ps over 30 endpoints), all on the read data ``o_rd``. The worst
path starts at a register of the one-hot read select, which the clock reaches
522 ps after its edge on this die of 332 um by 203 um, and crosses the die
through the AND-OR to the output port, against the absolute output delay. Its
detailed route was started and then stopped to leave the machine to the CI run,
so this unit has no routed layout.

The layouts below are of the release RTL, whose only change from the layouts
above is the read register of nd_sample_mem (commit f2c030d). Each ran with
``scripts/orfs.sh pnr <unit>`` on its own copy of a commit with that RTL:
4be63b1 for nd_estimator and nd_ingress, whose RTL has not changed since, and
09b4b29 for nd_sample_mem, and for nd_noise a commit that differs from
f28e391 only in a line of syn/config.mk for nd_verify. nd_estimator and
nd_ingress ran together, with three and four threads, and nd_noise with four
threads beside a CI run. nd_sample_mem ran with six threads as the only layout
on the machine, beside simulations and a model study, because its detailed
route is the largest in memory. The peak memory is the largest resident set
that ``/usr/bin/time -v`` gave for the run.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Cells after synthesis and after layout
     - Hold buffers, CTS and GRT
     - Router violations after each pass
     - WC setup and hold (ps)
     - BC setup and hold (ps)
     - Run time and peak memory
   * - nd_estimator, full size
     - 13,562 and 14,027
     - 0 and 2
     - 3,057, 243, 161, 12, 0
     - +470.7 and +48.0
     - +941.8 and +22.0
     - 22 min 40 s, 4.8 GB
   * - nd_ingress, ``CARRIERS 9``
     - 31,589 and 34,371
     - 1 and 465
     - 7,092, 715, 344, 2, 1, 1, 0
     - +39.7 and +34.3
     - +749.4 and +15.9
     - 50 min 28 s, 11.1 GB
   * - nd_sample_mem, ``BANKS 12``
     - 3,114 and 18,651
     - 852 and 423
     - 5,664, 805, 519, 25, 2, 1, 1, 0
     - +743.7 and +21.6
     - +984.3 and +6.3
     - 54 min 20 s, 17.7 GB
   * - nd_noise, full size
     - 30,239 and 32,565
     - 65 and 700
     - 7,294, 685, 382, 3, 0
     - +64.3 and +13.5
     - +769.0 and +13.2
     - 42 min 41 s, 11.0 GB

Every one of these layouts has no unrouted net and passed ``scripts/orfs.sh
pnr``. The cells after layout leave out fill cells, and those of nd_sample_mem
are mostly the tap cells and hold buffers of its 34,814 um2 die of macros. With
the read word registered at the port, the worst WC setup path of nd_sample_mem
runs from the write request port ``i_wr`` to a bank enable register, and no
longer ends at ``o_rd``.

nd_verify at ``LANES 2 CONTEXTS 2 CARRIERS 2 STATE_ROWS 64`` (36,797 cells
after synthesis, 12 macros) stopped twice in detailed placement with DPL-0036,
each time after about 15 minutes with six threads and at most 1.0 GB. On a
copy of commit b0551be at the shared 40 % utilization, clock tree synthesis
built the tree of 38,112 cells and could not legalize one leaf buffer of
``i_clk``. With ``CORE_UTILIZATION`` 35 for nd_verify alone, a die of 149.6 um
by 149.6 um, the detailed placement after the resizer could not legalize three
input buffers and two other cells. The 35 % setting was not kept. Before the
restart discard, at commit 6d304a0, the unit passed at 40 % with 35,976 cells
after synthesis.

With the earlier constraints, which gave hold the 50 ps uncertainty of setup,
these layouts passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells after synthesis
     - Cells after layout
     - DRC
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Result
   * - nd_codegen
     - 8cda9f5 (RTL 3cf0fdc)
     - 4,545
     - 10,294
     - 0
     - +825.2
     - +42.8
     - +1,142.4
     - +15.2
     - Passed
   * - nd_report_dma
     - a4d5bb5
     - 2,799
     - Not recorded (1,217 um2)
     - 0
     - +166.9
     - +35.8
     - +353.9
     - +15.5
     - Passed, second attempt
   * - nd_estimator
     - 13632e4
     - 11,526
     - 15,709 (1,814 um2)
     - 0
     - +275.3
     - +41.2
     - +353.1
     - +11.9
     - Passed
   * - nd_noise
     - 13632e4
     - 26,406
     - 39,086 (4,868 um2)
     - 0
     - +107.2
     - +54.6
     - +813.5
     - +19.9
     - Passed

nd_codegen and nd_report_dma have not changed in the RTL since their layouts.
The nd_estimator layout is that of the current RTL, with the DPDI sum
normalized before the CORDIC, and so is the nd_noise layout. Hold repair added
11,219 buffers to nd_noise (2,991 at clock tree synthesis and 8,228 in the
global-route pass), most of the 12,680 cells that the layout added.

With the earlier constraints, which gave hold the 50 ps uncertainty of setup,
the other units were started and did not finish a layout in the time
available. Their state when they were stopped is below. The global-route step
then repaired hold to a margin of 30 ps, and the repair took about 1.4 passes for every endpoint below the margin, one
endpoint a pass. The units of 35,000 to 60,000 cells had 4,000 to 7,200 such
endpoints, and on the shared machine the repair went through 2,000 to 3,000
passes an hour. Detailed routing of nd_noise and nd_fht_dpdi took 7 to 9 GB
each, so no more than two routes fit beside the simulations.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Where it stopped
   * - nd_sample_mem
     - c0e72d8
     - First attempt: the power grid could not repair the channels between
       the ring macros at a 2 um halo (PDN-0179). Second attempt, at the
       platform's 10 um halo: global placement did not converge, with the
       overflow still between 0.6 and 0.8 after 2,740 iterations and 19.5 %
       of the routing tiles overflowed, and it was stopped. The 33 macros
       have 256-bit data buses each. With the fixed macro array described
       under Sample memory floorplan, the floorplan, power grid and global
       placement pass, and the rest of the layout has not been run.
   * - nd_fht_dpdi
     - 13632e4
     - Global route passed (5,562 hold buffers, hold margin reached). The
       detailed route was killed by the kernel at 6.8 GB when the machine ran
       out of memory, started again from the global route, and stopped at
       10 % of its first pass with no violation.
   * - nd_scheduler
     - 184e652
     - Global route passed (8,077 hold buffers, hold margin reached). Stopped
       at the start of the detailed route.
   * - nd_search
     - c019733
     - First attempt stopped in the global-route hold repair at 4,600 passes
       of about 8,000 (5,761 endpoints). Second attempt, with
       ``ND_GRT_HOLD_MARGIN=0``: 20 endpoints to repair, stopped at the end of
       the global route.
   * - nd_regs
     - 13632e4
     - First attempt stopped in the global-route hold repair at 3,780 passes
       (5,475 endpoints). Second attempt with ``ND_GRT_HOLD_MARGIN=0``
       stopped in the global route.
   * - nd_peak
     - 599a7fc
     - First attempt stopped in the global-route hold repair at 2,820 passes
       (5,556 endpoints). Second attempt with ``ND_GRT_HOLD_MARGIN=0``
       stopped in the global route. This is the RTL before the placed-pulse
       change of the renewal marks.
   * - nd_ingress
     - 13632e4
     - Stopped in the global-route hold repair at 3,020 passes (7,124
       endpoints).
   * - nd_verify
     - c0e72d8
     - Stopped in the global-route hold repair at 1,090 passes (7,158
       endpoints).
   * - nd_controller
     - 13632e4
     - First attempt: clock tree synthesis inserted 18,187 hold buffers for
       3,749 endpoints (worst -312 ps, mostly inputs registered directly),
       and detailed placement could not fit them at 40 % utilization
       (DPL-0036). Second attempt at 25 % utilization
       (``ND_UTILIZATION_nd_controller``): clock tree synthesis passed, stopped
       in the global route. This is the RTL before the area cuts.

Every unit that passed has every signal net routed (none without wires in the
routed database) and no router violation. The cells after layout leave out
fill cells and include the tap cells, the port buffers and every buffer that
timing repair inserted.

The last hold repair of the flow runs after global routing, on global-route
parasitics. These put the fast-corner clock insertion of nd_estimator at
96.2 ps, where the routed tree gives 79.1 ps, so a register that drives an
output port directly lost 17 ps of hold after routing. The first nd_estimator
layout, with a 10 ps margin in that pass, ended with -4.0 ps of hold at BC on
such outputs. The configuration therefore repairs hold to a margin of 20 ps
(``ND_GRT_HOLD_MARGIN``, 30 ps before hold had its own uncertainty) in the
global-route pass only. The second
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

The nd_report_dma layouts were run with ``NUM_CORES=2`` from the RTL of commit
26ee086, which holds the registered interrupt count. The first stopped at clock
tree synthesis when hold repair reached the same cap on the wide AXI write
outputs, so syn/grt_hold.tcl now raises the cap at clock tree synthesis as
well, and the second layout passed.

Sample memory floorplan
~~~~~~~~~~~~~~~~~~~~~~~

nd_sample_mem has a die of its own and a fixed macro array, both set in
syn/config.mk. syn/sample_mem_macros.tcl places the ring macros
(fakeram7_256x256, 33.25 by 84 um) and the flow reads it as
``MACRO_PLACEMENT_TCL``, so the automatic macro placer finds every macro fixed
and skips its own placement. The macros stand in rows of at most 11 in bank
order, bank 0 at the lower left, all in R0. The 33 banks of the full size
take 3 rows of 11, and the 12 of the layout size 2 rows of 6. syn/config.mk
takes the bank count from ``VERILOG_TOP_PARAMS`` and gives the script the
shape of the array (``ND_SMEM_ROWS``, ``ND_SMEM_COLUMNS``). The die is that of
the full array less one column pitch for each missing column and one row
pitch for each missing row. Every signal pin of the macro (256 read
data bits, 256 write data bits, the address and the controls) is on M4 on its
left edge, 523 pins at a pitch of 0.144 um along its whole height, so each
macro faces a channel of its own on its left. The other units keep the
automatic macro placer with a 2 um halo.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Die (``DIE_AREA``)
     - 598.32 by 297.54 um at 33 banks and 331.83 by 202.5 um at 12, core
       inset by 1.08 um (``CORE_AREA``)
   * - Column pitch and pin channel
     - 53.298 um, a 20.05 um channel on the pin side of every macro
   * - Row pitch and channel between rows
     - 95.04 um, 11.04 um
   * - Cell rows in a pin channel
     - 16.05 um wide, after the 2 um row halo on each side
   * - Power straps in a pin channel
     - 2 or 3 VDD and VSS pairs on M5 (5.4 um pitch), with M6 straps across
       the macros every 5.4 um
   * - Design area and utilization after floorplan
     - 93,837 um2 (92,169 um2 of it macros), 53 % of the core at 33 banks,
       and 34,204 um2, 52 % at 12
   * - Power grid
     - No warning from pdngen. ``check_power_grid`` finds every VDD and VSS
       shape connected.
   * - Global placement
     - Overflow 0.098 at iteration 1,742 (the flow stops at 0.10), 1,661
       iterations of them in routability mode
   * - Routing congestion estimate at the end of global placement
     - 1.063 (weighted), 1.0 % of the routing tiles overflowed
   * - Design area and cell area after global placement
     - 95,714 um2, 54 % of the core, with 2,865 um2 of cells (1,627 um2 from
       synthesis, the rest buffers of the timing-driven placement)
   * - Run time and memory of global placement
     - 48.6 min (24.5 min of CPU) and 1.56 GB with ``NUM_CORES=2``

The figures of the 33-bank array were measured with ``NUM_CORES=2
scripts/orfs.sh place nd_sample_mem``, which runs the flow through global placement only, in the
folder of the layout, and prints the design area and the last placement
iteration. The RTL was that of commit 65d158a. The pin channels carry the
multiplexer of the read data and the buffers of the write data, 19,000 cells
in all, so their width is set by the 523 pin wires of each macro and by the
straps, not by cell area. The routability mode did not reach its target
congestion and kept the placement of the least congestion it saw. The layout
of the 33-bank array has not been run. The design area at 12 banks is that of
the floorplan step of the flow (2_2_floorplan_macro) at commit ee80d26.

Gate-level check
----------------

The synthesized netlists are simulated outside ``make test``. Every check runs
on a copy of the netlist that Yosys has flattened onto the cell functions of
the flow's Liberty files, so Icarus and Verilator read plain assignments and
flops and no cell model. A target synthesizes a missing or out-of-date netlist
in build/synth with scripts/orfs.sh first. Set ``GATE_SYNTH`` to take the
netlists from another build folder, for example one synthesized from a copy
with ``ND_SRC``.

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

dv/gate/flatten.tcl reads the five RVT Liberty files of the slow corner that the
flow maps onto (AO, INVBUF, OA, SEQ and SIMPLE) with ``read_liberty``, which
turns the function of each cell into gates and each ``ff`` group into a flop.
The Liberty files of the five memory macros are read as black boxes, so the
macros stay instances and are simulated by the models in dv/front/models. Yosys
then reads the netlist with slang, flattens it, removes the wires left by the
cell pins, renames the module with the suffix _netlist and writes it with its
port list to build/gate/flat/<unit>_netlist.v and .v.ports. A netlist that
instantiates a cell Yosys did not read stops the flattening as an unknown
module.

Yosys reads 192 of the 202 cells in the five files. The ten clock-gating cells
(ICGx1, ICGx2, ICGx2p67DC, ICGx3, ICGx4, ICGx4DC, ICGx5, ICGx5p33DC,
ICGx6p67DC and ICGx8DC) are left out (``-ignore_miss_func``), because their
latch is a ``statetable`` on an internal pin and their GCLK output has a
``state_function``, and ``read_liberty`` takes neither. The flow inserts no
clock gates, so no netlist contains them.

``make gate-cells`` proves each of the 169 combinational RVT cells equal to its
vendor model for every input value (Yosys ``miter`` and ``sat``). The vendor
models are read without their specify blocks and without the flop primitives,
which Yosys does not parse. All 169 cells are equal, and the check was seen to
fail with AND2x2 changed to an OR in a copy of the models. The flops are not
compared, because their vendor models are UDP tables.

Reset from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-<unit>`` runs ``scripts/gate_sim.sh <unit> <netlist>`` on the
flattened netlist. The script writes a testbench from the port list
(dv/gate/gate_bench.py) and compiles it in Icarus 13 with a copy of the netlist
and the macro models of dv/front/models. In that copy dv/gate/icarus_flops.py
gathers the flops, which Yosys writes one process each, into banks of 256 flops
of one clock (dv/gate/gate_flops.sv). You need this for netlists past about
50,000 cells, because Icarus looks up the signals of each process in a linear
list of the one flat scope and compares the clock events of the processes pair
by pair, so its compile time grew with the square of the netlist. The script
refuses a netlist with any process other than a rising-edge flop. The banks
cut the compile of nd_regs from 93 s to 19 s and the check of nd_controller
from 245 s (one instance a flop) to 53 s. The script is a rewrite of the
netlist text of the project's own, checked three ways: the nd_regs register
bench gave the same log on the banked and unbanked copies, a copy of
nd_codegen with ``o_table_ready`` held unknown still failed, and a netlist with
a falling-edge process was refused. Every flop and every macro row starts unknown.
The testbench drives every input to 0, holds ``i_rst_n`` low for four cycles and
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

Only the slot bit of the quiet mark of nd_noise (``o_job_quiet``) is unknown
after reset while its valid bit is 0. It is shifted in from a pipeline without
reset and is known from the fourth cycle after reset. Every other excused field
is unknown from power-up until its record is first loaded.

The testbench was checked once against a netlist that must fail. A copy of
nd_estimator with the reset of its report valid flop removed was synthesized
and run. The check failed, with ``o_report_valid`` unknown in reset and in every
idle cycle, and with ``o_report`` no longer excused. That run used the vendor
cell models, before the netlists were flattened.

Unknown values pass through the gates that Yosys writes as through the
Verilog operators, which can be more pessimistic than a vendor model. Inputs
are held at 0 during and after reset, and a reset with unknown inputs was not
run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Output bits
     - Excused while valid is 0
     - Result
   * - nd_report_dma
     - 0595055
     - 2,799
     - 267
     - 168
     - Passed
   * - nd_codegen
     - 0595055
     - 4,545
     - 1,249
     - 1,248
     - Passed
   * - nd_estimator
     - 0595055
     - 13,562
     - 258
     - 256
     - Passed
   * - nd_sample_mem
     - e66ff06
     - 6,668
     - 266
     - 256
     - Passed
   * - nd_fht_dpdi
     - 0595055
     - 29,518
     - 142
     - 140
     - Passed
   * - nd_noise
     - 0595055
     - 30,239
     - 2,066
     - 1
     - Passed
   * - nd_ingress
     - 0595055
     - 49,476
     - 1,407
     - 330
     - Passed
   * - nd_regs
     - 64299b3
     - 55,544
     - 1,679
     - 0
     - Passed
   * - nd_scheduler
     - e033aa0
     - 65,878
     - 741
     - 31
     - Passed
   * - nd_peak
     - 0595055
     - 92,313
     - 131
     - 116
     - Passed
   * - nd_verify
     - 87a4060
     - 128,225
     - 903
     - 349
     - Passed
   * - nd_search
     - 0595055
     - 136,176
     - 122
     - 14
     - Passed
   * - nd_controller
     - 64299b3
     - 187,706
     - 3,847
     - 3,096
     - Passed

Each netlist was synthesized with ``scripts/orfs.sh synth <unit>`` from a copy
of the RTL of the commit given (``ND_SRC``). Commit 596504d holds the RTL of
this release, and the RTL of every unit is the same there as at the commit
given, except nd_sample_mem, whose grants became inputs at commit e66ff06. The netlists of nd_scheduler and of the eight units of commit 0595055
have the cell counts of the netlists of commit 6d304a0 (9e4756d for
nd_search), whose RTL differs only in the reason type of nd_pkg, which only
nd_controller reads.

.. list-table::
   :header-rows: 1

   * - Unit
     - Synthesis
     - Flattening
     - Cells after flattening
     - ``make gate-<unit>``
   * - nd_report_dma
     - 19 s, 0.29 GB
     - 1.3 s, 0.09 GB
     - 6,526
     - 2.5 s
   * - nd_codegen
     - 19 s, 0.29 GB
     - 1.5 s, 0.09 GB
     - 6,164
     - 2.7 s
   * - nd_estimator
     - 36 s, 0.31 GB
     - 4.8 s, 0.17 GB
     - 35,243
     - 7.3 s
   * - nd_sample_mem
     - 46 s, 0.32 GB
     - 3.2 s, 0.14 GB
     - 18,268
     - 5.9 s
   * - nd_fht_dpdi
     - 1 min 20 s, 0.35 GB
     - 8.0 s, 0.32 GB
     - 80,367
     - 12 s
   * - nd_noise
     - 1 min 6 s, 0.35 GB
     - 6.6 s, 0.32 GB
     - 73,762
     - 11 s
   * - nd_ingress
     - 1 min 26 s, 0.39 GB
     - 16 s, 0.50 GB
     - 107,982
     - 22 s
   * - nd_regs
     - 6 min 48 s, 0.41 GB
     - 27 s, 0.57 GB
     - 123,795
     - 1 min 7 s
   * - nd_scheduler
     - 8 min 22 s, 0.58 GB
     - 30 s, 0.68 GB
     - 155,330
     - 43 s
   * - nd_peak
     - 2 min 43 s, 0.50 GB
     - 19 s, 0.93 GB
     - 204,015
     - 28 s
   * - nd_verify
     - 5 min 39 s, 0.58 GB
     - 51 s, 1.27 GB
     - 291,588
     - 1 min 5 s
   * - nd_search
     - 2 min 59 s, 0.59 GB
     - 45 s, 1.30 GB
     - 294,567
     - 57 s
   * - nd_controller
     - 26 min 37 s, 1.04 GB
     - 1 min 56 s, 1.80 GB
     - 447,379
     - 2 min 52 s

The synthesis figures are those of ``scripts/orfs.sh synth <unit>`` with
``NUM_CORES=2``. The synthesis of nd_controller was held stopped for part of
its time while the machine was short of memory. At commit b3e9014, before its
last change, it took 8 min 15 s. The checks ran with ``GATE_SYNTH`` naming a
link to build/synth, so that make took each netlist as it stood and did not
synthesize it again from the RTL of the worktree. The time of ``make
gate-<unit>`` includes the flattening, which was also its largest process.
Every run shared the machine with two or three unit layouts and other
simulations, with the load between 11 and 21 on 8 cores, so the times vary
with the load more than with the netlist.

``make gate-nd_rach_top`` passed on the whole-block netlist of the release
RTL (commit f2c030d) in 5 min 23 s and 7.7 GB, of which the flattening took
214 s. 196 output bits are unknown before the first edge, and every one of
the 249 output bits in 19 ports is known after the fourth reset edge and in
the 16 idle cycles, with 168 excused as below. The unit netlist of
nd_sample_mem with its read register passed ``make gate-nd_sample_mem``
(266 output bits, the 256 of the read word excused while its valid bit is
low) and top_single alone in the RTL top (``make gate-top-units
GATE_TOP_UNITS=nd_sample_mem``, 20 s to convert and 1 min 51 s to compile), on
a copy of commit 4f90eed, whose RTL is that of the release. Earlier,
``make gate-nd_rach_top`` passed on the netlist of commit 8d668f5 in 5 min
49 s and 7.7 GB, and its other figures were not recorded. With ``GATE_SYNTH`` set to the build of
``make synth`` at commit 6d304a0 and ``GATE_MEM_LIMIT=11264`` it passed as
well, with the figures that follow. The flattened
netlist has 1,770,081 cells, 110,474 of them flops. 196 output bits are
unknown before the first edge, and every one of the 249 output bits in 19
ports is known after the fourth reset edge and in the 16 idle cycles, with 168
excused (``o_m_axi_awaddr`` while ``o_m_axi_awvalid`` is low and
``o_m_axi_wdata`` while ``o_m_axi_wvalid`` is low). The flattening took 5 min
49 s and 7.4 GB, and the Icarus check 2 min 0 s and 4.8 GB. Two earlier
flattenings were stopped by the kernel while Yosys read the netlist, at 6.9
and 7.7 GB, beside a detailed route of 15 GB, so the whole-block flattening
needs about 8 GB free.

Unit testbenches on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-back``, ``make gate-front`` and ``make gate-search`` build the
testbenches of four units in Verilator with the unit's netlist behind an
adapter (below) in place of its RTL, the other modules of the testbench in RTL,
and random initial state (``+verilator+rand+reset+2``). Verilator simulates two
states, so these runs check function, and unknown values are left to the reset
check above.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Tests
     - Result
   * - ``make gate-back``
     - nd_estimator, nd_report_dma
     - back_est_cordic, back_est_throughput, back_est_reset, back_est_wide_sum,
       back_dma_burst, back_dma_backpressure, back_dma_drop, back_dma_error,
       back_dma_coalesce, back_dma_disable
     - Passed, all 10
   * - ``make gate-front``
     - nd_sample_mem
     - front_smem, front_chain
     - Passed, both
   * - ``make gate-search``
     - nd_fht_dpdi
     - search_m256, search_restart
     - Passed, both

The estimator testbench (dv/back/tb_back_est.sv) compares the normalized sum at
the CORDIC input with its own model through ``u_dut.u_cordic_first``, an
instance that only the RTL has. The gate build defines ``ND_GATE``, which leaves
that probe out, so on a netlist the normalization is checked only through the
frequency of every report, which is compared bit for bit with the testbench's
model and the reference model. Every other check of the four estimator tests
runs on both builds.

``make gate-back`` passed with the nd_estimator and nd_report_dma netlists of
the reset table (commit 0595055). Its Verilator conversion took 38 s and
0.37 GB, and the C++ compile 6 min 26 s and 1.58 GB, most of it in the
estimator testbench's coroutine at -O1. The same four estimator tests also
passed on the RTL with the probe in place. ``make gate-search`` passed with
the nd_fht_dpdi netlist of 0595055 (26 s and 0.45 GB to convert, 1 min 50 s
and 0.41 GB to compile), and ``make gate-front`` with the nd_sample_mem
netlist of e66ff06 (17 s and 0.33 GB, then 56 s and 0.67 GB). Every
test ran in under 5 s.

Top-level test on the netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top-mixed`` builds the top-level harness of dv/top in Verilator
with the netlists of the units in ``GATE_MIXED_UNITS`` in place of their RTL and
runs top_single, the shortest test that carries a preamble from the sample port
to a report that is compared with the model (``GATE_TOP_TEST`` names another
test). By default the units are nd_sample_mem, nd_fht_dpdi, nd_estimator and
nd_report_dma, so the preamble passes through the sample memory and DPDI
netlists and its report through the estimator and DMA netlists to the AXI
port. ``make gate-top`` is the same build with the whole-block netlist in place
of nd_rach_top, and ``make gate-top-units`` runs it once for each unit with
that unit's netlist alone, and counts a unit whose build and run do not finish
within ``GATE_UNIT_TIMEOUT`` (4,800 s) as failed.

A netlist replaces its unit through an adapter. dv/gate/gate_adapter.py copies
the module header of the unit from its RTL and connects each port to the
netlist port of the same name with a streaming concatenation, which packs an
unpacked array element 0 first, as Yosys flattens it. The script stops when the
header and the netlist have a different number of ports, and the adapter stops
the build on a port whose width differs.

Each build converts the design in Verilator and compiles the C++ in two timed
steps, and prints the time and the largest process of each. Every process of
a step, and of the flattening and the Icarus check as well, is held to
``GATE_MEM_LIMIT`` (8,192 MB of virtual memory by default) with ``ulimit``. Verilator writes 16 groups of C++ (``GATE_GROUPS``) and both steps
use two jobs (``GATE_JOBS``), because one group of the nd_search build took
1.2 GB to compile.

Build figures
~~~~~~~~~~~~~

Verilator inlines every cell instance into the module of the unit, and in a
netlist of over 100,000 cells that pass alone outlasted the rest of the
conversion: with the vendor cell models the builds of nd_search and nd_verify
did not get through conversion in 40 minutes, and the whole-block build was
stopped after 37 minutes with 6.6 GB resident. Before the Yosys flattening, a
Python script wrote each cell of a copy of the netlist as one assignment of
its Liberty function. The flattened netlist has about twice as many
assignments, one for each gate of a cell function, and Verilator needs more
time and memory for them.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Cells
     - Rewrite before Verilator
     - Verilator conversion
     - C++ compile
   * - nd_verify, cells written by the Python script
     - 125,270
     - Not measured
     - 3 min 46 s (1.8 min of CPU), 0.99 GB
     - Not run
   * - nd_verify, flattened by Yosys
     - 125,270
     - 5 min 42 s, 1.30 GB
     - 8 min 26 s (2.5 min of CPU), 1.56 GB
     - 31 min 45 s, 1.12 GB
   * - nd_rach_top, cells written by the Python script (commit d06a627)
     - 720,754
     - 38 s, 0.55 GB
     - 17.8 min (8.6 min of CPU), 5.02 GB
     - Stopped by the kernel, then 7.5 min by hand with six jobs
   * - nd_rach_top, flattened by Yosys (commit 6d304a0)
     - 783,351
     - 5 min 49 s, 7.4 GB
     - 10 min 13 s (10.3 min of CPU), 9.04 GB
     - 29 min 26 s, 1.78 GB

Both nd_verify builds used the netlist synthesized from commit 9e4756d, two
jobs and -O1, on a machine loaded to about 25 jobs on 8 cores, so the elapsed
times are long and the CPU times compare better. The build of the Python
rewrite is the flow before this change, stopped after the conversion. The
whole-block build (``make gate-top`` with ``GATE_SYNTH`` set to the build of
``make synth`` at commit 6d304a0, ``GATE_MEM_LIMIT=11264`` and two jobs) ran
beside a unit layout. Its conversion needs ``GATE_MEM_LIMIT`` raised past the
default of 8,192 MB. top_single on it was started and stopped after 293 s at
cycle 4,068 of 736,882, when the codegen table was built and carrier 0
committed. At that rate the test would take about 15 hours, so it
has no result.

Top-level results
~~~~~~~~~~~~~~~~~

Every unit netlist of the reset table was run in top_single in one of five
groups of up to about 190,000 cells, each group in one build with the RTL top
of commit 64299b3, which differs from the release only in nd_sample_mem. Group
D held the nd_sample_mem netlist of 64299b3 (19,021 cells), and the netlist
of commit e66ff06, whose grants are inputs, was run alone in the RTL top of
that commit (``make gate-top-units GATE_TOP_UNITS=nd_sample_mem``, row F):

.. code-block:: sh

   make gate-top-mixed GATE_MIXED_UNITS="nd_peak nd_ingress nd_codegen nd_report_dma" GATE_MIXED_BUILD=build/gate/groupA
   make gate-top-mixed GATE_MIXED_UNITS="nd_search nd_estimator" GATE_MIXED_BUILD=build/gate/groupB
   make gate-top-mixed GATE_MIXED_UNITS="nd_verify nd_fht_dpdi" GATE_MIXED_BUILD=build/gate/groupC
   make gate-top-mixed GATE_MIXED_UNITS="nd_scheduler nd_regs nd_noise nd_sample_mem" GATE_MIXED_BUILD=build/gate/groupD
   make gate-top-mixed GATE_MIXED_UNITS="nd_controller" GATE_MIXED_BUILD=build/gate/groupE

.. list-table::
   :header-rows: 1

   * - Group
     - Cells
     - Verilator conversion
     - C++ compile
     - top_single
   * - A: nd_peak, nd_ingress, nd_codegen, nd_report_dma
     - 149,133
     - 2 min 56 s (2.0 min of CPU), 1.75 GB
     - 5 min 32 s (8.4 min of CPU), 0.61 GB
     - Passed, 736,882 cycles in 401 s, 11 MB
   * - B: nd_search, nd_estimator
     - 149,738
     - 2 min 25 s (2.3 min of CPU), 1.80 GB
     - 8 min 53 s (13.3 min of CPU), 0.82 GB
     - Passed, 736,882 cycles in 280 s, 11 MB
   * - C: nd_verify, nd_fht_dpdi
     - 157,743
     - 2 min 42 s (2.7 min of CPU), 2.02 GB
     - 6 min 33 s (12.2 min of CPU), 1.11 GB
     - Passed, 736,882 cycles in 259 s, 12 MB
   * - D: nd_scheduler, nd_regs, nd_noise, nd_sample_mem
     - 170,682
     - 3 min 54 s (3.0 min of CPU), 2.22 GB
     - 7 min 15 s (13.3 min of CPU), 0.87 GB
     - Passed, 736,882 cycles in 415 s, 12 MB
   * - E: nd_controller
     - 187,706
     - 3 min 3 s (3.0 min of CPU), 2.42 GB
     - 6 min 51 s (12.7 min of CPU), 0.63 GB
     - Passed, 736,882 cycles in 540 s, 12 MB
   * - F: nd_sample_mem of e66ff06
     - 6,668
     - 20 s (0.3 min of CPU), 0.28 GB
     - 1 min 53 s (3.1 min of CPU), 0.70 GB
     - Passed, 736,882 cycles in 49 s, 8 MB

The cells of a group are the sum of its netlists after synthesis. Each build
used two jobs (``GATE_JOBS``) and ``GATE_MEM_LIMIT=6144`` (row F the default
of 8192), beside other layouts and simulations with the load between 11 and 21
on 8 cores, so the CPU times compare better than the elapsed times. The run of a group
overlapped the build of the next. Every run gave the same report at cycle
601,665 (carrier 0, signature 5, timing 2366, frequency 5210), and the harness
compared it with the model's prediction. The memory of a run is the largest
resident size of the test process.

Netlists of the same units before the last RTL changes passed top_single the
same way, each in the RTL top of its own commit: nd_controller of commits
e033aa0 and b3e9014 alone, nd_verify of e033aa0 in group C, and nd_regs and
nd_sample_mem of e033aa0 in group D. So did groups A and B in the RTL top of
e033aa0, and group C with the nd_verify netlist of 87a4060 in that of
b3e9014.

Not run
-------

* Layout of the whole block.
* A routed layout of nd_sample_mem, whose 12-bank layout at commit 37303e9
  was stopped in its detailed route (under Layouts with the referred input
  delays).
* Layouts of nd_estimator, nd_ingress, nd_noise, nd_scheduler and nd_verify
  with the input delays referred to a register clock pin, and of nd_verify on
  the RTL of this release. Their layouts with the absolute input delays are
  under Layouts with the separate hold uncertainty.
* Setup and hold at the fast and slow corners with the parasitics of a layout
  of the whole block, and timing of the ports between units, which are only
  modelled by the port delays.
* top_single on the whole-block netlist (``make gate-top``), because it would
  take about 15 hours. It was built and started on the netlist of commit
  6d304a0 (Build figures above).
* top_single with each unit netlist alone in the RTL top (``make
  gate-top-units``) except those of nd_controller and nd_sample_mem, and any
  other top-level test on a unit netlist. The other unit netlists of this
  release were run only in the groups above.
