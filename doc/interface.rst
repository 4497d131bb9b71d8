Interface specification
=======================

nd_rach_top is a single-clock block. Every input is sampled on the rising
edge of ``i_clk``, and ``i_rst_n`` is a synchronous active-low reset of the
whole block. There is no other clock or reset domain. The arithmetic behind
the statistics and reports is given in the algorithm specification
(algorithm.rst).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - i_clk
     - in
     - 1
     - Clock, near 425 MHz
   * - i_rst_n
     - in
     - 1
     - Synchronous reset, active low
   * - i_s_axis_tvalid
     - in
     - 1
     - Sample beat valid
   * - o_s_axis_tready
     - out
     - 1
     - Sample beat ready, low only in reset
   * - i_s_axis_tdata
     - in
     - 32
     - I in [11:0], Q in [27:16], other bits ignored
   * - i_s_axis_tuser
     - in
     - 4
     - Carrier number
   * - i_frame_tick
     - in
     - 1
     - One-cycle frame pulse, applies to every carrier
   * - o_m_axi_awvalid
     - out
     - 1
     - Write address valid
   * - i_m_axi_awready
     - in
     - 1
     - Write address ready
   * - o_m_axi_awid
     - out
     - 4
     - Always 0
   * - o_m_axi_awaddr
     - out
     - 40
     - RING_BASE + 32 * slot
   * - o_m_axi_awlen
     - out
     - 8
     - Always 1 (two beats)
   * - o_m_axi_awsize
     - out
     - 3
     - Always 4 (16 bytes)
   * - o_m_axi_awburst
     - out
     - 2
     - Always 1 (INCR)
   * - o_m_axi_awcache
     - out
     - 4
     - Always 4'b0010
   * - o_m_axi_awprot
     - out
     - 3
     - Always 0
   * - o_m_axi_awlock
     - out
     - 1
     - Always 0
   * - o_m_axi_wvalid
     - out
     - 1
     - Write data valid
   * - i_m_axi_wready
     - in
     - 1
     - Write data ready
   * - o_m_axi_wdata
     - out
     - 128
     - Report words 0 to 3, then 4 to 7
   * - o_m_axi_wstrb
     - out
     - 16
     - Always all ones
   * - o_m_axi_wlast
     - out
     - 1
     - High on the second beat
   * - i_m_axi_bvalid
     - in
     - 1
     - Write response valid
   * - o_m_axi_bready
     - out
     - 1
     - Write response ready, high outside reset
   * - i_m_axi_bid
     - in
     - 4
     - Ignored
   * - i_m_axi_bresp
     - in
     - 2
     - OKAY (0) or an error (SLVERR 2, DECERR 3; EXOKAY 1 counts as an error)
   * - i_apb_psel
     - in
     - 1
     - APB4 select
   * - i_apb_penable
     - in
     - 1
     - APB4 enable
   * - i_apb_pwrite
     - in
     - 1
     - APB4 write
   * - i_apb_paddr
     - in
     - 12
     - Byte address, bits [1:0] ignored
   * - i_apb_pwdata
     - in
     - 32
     - Write data
   * - i_apb_pstrb
     - in
     - 4
     - Write strobes, all ones required
   * - i_apb_pprot
     - in
     - 3
     - Ignored
   * - o_apb_pready
     - out
     - 1
     - Transfer done
   * - o_apb_prdata
     - out
     - 32
     - Read data
   * - o_apb_pslverr
     - out
     - 1
     - Transfer error
   * - o_irq
     - out
     - 1
     - Level interrupt, registered

Reset
-----

A rising edge at which ``i_rst_n`` is low returns every control state to its
reset value. In every cycle in which ``i_rst_n`` is low, o_s_axis_tready,
o_apb_pready, o_apb_pslverr, o_m_axi_awvalid, o_m_axi_wvalid,
o_m_axi_bready and o_irq are low, so no port completes a transfer at a reset
edge. In the first cycle in which ``i_rst_n`` is high, o_s_axis_tready and
o_m_axi_bready are high, so a beat presented in that cycle is taken at the
next edge, and an APB setup phase presented in that cycle starts a transfer.
The AXI slave port must be reset with the block (AXI4 has one reset for both
ends of a link), because a burst that the slave has accepted in part at a
reset cannot be finished.

The sample memory, context memory and report memory are not cleared.
Nothing reads them before it has written them.

Sample input
------------

o_s_axis_tready is high in every cycle outside reset, so every beat is taken
in the cycle it is offered. A beat for a carrier that is not enabled (or with
CTRL.ENABLE low) is taken, discarded and counted in the carrier's DISCARDS
counter. A beat for an enabled carrier is requantized and written to the
carrier's ring as the algorithm specification describes. A carrier can take
beats back to back.

A beat that completes a chip writes that chip's ring word. Opening a new ring
word clears its 16 chips of the previous lap, so a write of chip a reaches back
to chip ``(a | 15) - ring``. If that chip or an earlier one is still needed by
a pending search job or a live context, the write is still done, the carrier's OVERFLOWS counter is incremented, and the
reader that loses the chip counts its lost hypotheses in DROPPED_HYPS.

Frame tick
----------

A frame tick anchors the slot timing of every enabled carrier at the chip it
is filling. Slot 0 then starts WINDOW_OFFSET chips later, and slot numbers
count from there. A tick is aligned when the new slot 0 starts exactly where
the carrier's next slot would have started, and moved otherwise. A moved tick
drops the search job of the slot in progress, adds its 192 hypotheses to
DROPPED_HYPS and clears the carrier's Tprev. Only the job of the slot in
progress is dropped. A job of the previous slot that still waits for the end
of its window runs on. An aligned tick leaves the slot in progress running,
so a moved tick later in that slot still drops its job. No slot is in
progress before the carrier's first slot 0 after it is enabled or restarted,
nor after a moved tick until its slot 0 starts, and a tick then drops nothing
and counts nothing. Live contexts keep their positions in the sample stream
and are not affected.

Configuration and commit
------------------------

Software writes a carrier's configuration into the shadow registers CFG0 to
CFG3 and then writes 1 to COMMIT. The commit is checked, and the APB write of
COMMIT completes (PREADY) only when the check is done, within 64 cycles. A
commit is refused, and the old configuration stays in force, when a field is
illegal (ERROR.CONFIG) or when the admission check fails (ERROR.ADMISSION).

.. list-table:: Illegal fields
   :header-rows: 1

   * - Field
     - Legal values
   * - RATE, NW, M
     - 0 to 2
   * - R
     - 4 to 16
   * - WINDOW_OFFSET
     - below N_W
   * - AGC_GAIN_INIT
     - 16 or more
   * - XI_CPRE, XI_CUW, XI_VER
     - 1 or more
   * - NEARFAR
     - Every value, 0 to 4095

An admitted commit is pending until it takes effect. For an enabled carrier
it takes effect at the carrier's next slot boundary, and for a disabled
carrier (or with CTRL.ENABLE low) in the next cycle. When it takes effect the
carrier restarts: its pending search job and verification blocks are
discarded, its live contexts end as rejects (reconfigured, or disabled when
the new configuration disables it), its ring, chip count, AGC and noise
estimate restart, its search reference (Tprev) is cleared, and slot 0 starts
WINDOW_OFFSET chips after the restart. A new NEARFAR, like every other field
of CFG0 to CFG3, therefore never meets a live context of the carrier.
While a commit is pending, a write to CFG0 to CFG3 of that carrier is refused
with PSLVERR, and a second COMMIT is ignored.

Writing GOLD_CODE rebuilds the segment-start table (about 4,000 cycles, shown
by STATUS.TABLE_BUILDING) and restarts every enabled carrier at once, as
above. The table for the reset code 1 is also built after every reset, so
STATUS.TABLE_BUILDING reads 1 for about 4,000 cycles after it. Search and
verification start no new work until the table is built. Changing
CTRL.ENABLE from 0 to 1 restarts every enabled carrier, and a CTRL write that
leaves it at 1 restarts nothing. Clearing it stops them all (contexts end as
disabled).

For a carrier that is not in a pair, a beat taken at the edge that completes
a CTRL write that sets ENABLE, a GOLD_CODE write or a COMMIT of a disabled
carrier is the first beat of the new run. A beat taken at an earlier edge
belongs to the old run.

Admission check
---------------

For each carrier j in the configuration that would result from the commit
(the carrier's new configuration, every other carrier's pending or else
active one, enabled carriers only), with P_j = 6 passes when M = 128 and 4
otherwise, ``Q_j = N_W + 25`` cycles a pass (plus 64 when the enabled set
mixes M = 128 with another M), and ``s_j = rate_j + 16 - log2(N_W_j)``:

.. code-block:: text

   load     = sum over j of (P_j * Q_j) << s_j
   job_c    = max over j with W_j > W_c, such that some i has W_i > W_j, of P_j * Q_j
   pass_c   = max over j with W_j > W_c of Q_j
   block    = max over c of (job_c + pass_c) << s_c
   admitted = load + block <= CAPACITY * 62259

Here W_j is the word period in cycles, compared as ``log2(N_W_j) -
rate_j``. The check bounds the search load with the blocking that earliest
deadline first at pass granularity allows when only two jobs can be in
progress. A commit that disables a carrier is always admitted.

Reports and the host ring
-------------------------

The host ring is RING_SIZE slots of 32 bytes at RING_BASE (32-byte aligned).
The block writes reports to slot RING_WR and software reads from slot
RING_RD. The ring is full when ``(slot + 1) mod RING_SIZE = RING_RD`` for the
slot that the next report would take. A report that finds the ring full is
dropped, counted in REPORT_DROPS, and sets INT_STATUS.DROP.

Each report is one INCR burst of two 128-bit beats on ID 0, with up to 16
bursts outstanding. AW and W are independent, and the W beats of a burst can
precede its AW. A report stays in the block until its BRESP. RING_WR advances
over a report only when its own response and those of every earlier report
were OKAY, so software never sees a slot that is not written.

An error response sets ERROR.AXI and halts the DMA: it issues no new bursts
and collects the responses of the bursts still outstanding. Responses
collected while the DMA is halted set no ERROR bit, even those that arrive
after ERROR.AXI is cleared, and their reports are issued again. RING_WR stays
at the first failed report. When software clears ERROR.AXI, the DMA issues
again from that report in order, rewriting any later report that had already
been written. Clearing DMA_ENABLE stops new bursts after the current one, and
reports wait in the block (up to 32 of them, after which the estimator and
then the controller stall).

To move or resize the ring, you clear DMA_ENABLE and retry the RING_BASE_LO,
RING_BASE_HI or RING_SIZE write until it is accepted. While the DMA is halted
after an error, such a write is accepted once every response has been
collected (and DMA_ENABLE is clear), and the reissue then starts at slot
RING_WR of the new ring. RING_WR and RING_RD keep their values across a move,
so you read the old ring up to RING_WR before the write.

Interrupt
---------

o_irq is high when ``INT_STATUS & INT_ENABLE`` is not zero, one cycle after
the cause. A W1C write that clears the last set bit lowers o_irq at the edge
that completes it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Condition
   * - 0
     - COUNT
     - Unread reports ``(RING_WR - RING_RD) mod RING_SIZE`` at least
       COAL_COUNT (COAL_COUNT = 0 disables it). A level, not latched.
   * - 1
     - TIMER
     - The coalescing timer has reached COAL_TIMER (0 disables it). The timer
       counts cycles while there are unread reports and restarts from zero
       when RING_RD changes or no report is unread. A level.
   * - 2
     - ERROR
     - Any ERROR bit is set. A level.
   * - 3
     - DROP
     - A report was dropped. Latched, write one to clear.

Register map
------------

Registers are 32 bits wide. A read of a write-only register returns zero, and so
do bits that no field of a register names. Writes to those bits are ignored.

APB transfers take one wait state: PREADY is high in the second cycle of the
access phase. A COMMIT write can take up to 64 wait states. A write takes
effect at the edge that completes it (PREADY high), and a COMMIT is admitted
or refused at the edge before. PSLVERR is returned with PREADY, and the
transfer then changes nothing, for an unmapped address, a write to a read-only
register, a write with PSTRB not all ones, or a write that the register refuses
(shown below).

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4E445241
     - Block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010100
     - Register map version
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE, [1] DMA_ENABLE
   * - 0x00C
     - GOLD_CODE
     - RW
     - 1
     - [12:0] gateway code. Writing 0 is refused.
   * - 0x010
     - CAPACITY
     - RW
     - 332
     - [15:0] clock cycles per chip at 1.28 Mcps. It is read by the
       admission check and the context timeout. A write does not recheck the
       configuration in force.
   * - 0x014
     - SEARCH_CFG
     - RW
     - 0x00044030
     - [7:0] EXCLUSION (4.4, below 0x30 refused), [15:8] SIDELOBE (0.8),
       [18:16] NOISE_SHIFT
   * - 0x018
     - NOISE_FLOOR
     - RW
     - 1
     - [31:0] noise floor. Writing 0 is refused.
   * - 0x01C
     - STATUS
     - RO
     - 0
     - [0] TABLE_BUILDING, [1] DMA_HALTED, [2] ADMISSION_BUSY
   * - 0x020
     - ERROR
     - W1C
     - 0
     - [0] ADMISSION, [1] AXI, [2] CONFIG, [3] PAIR_ORDER
   * - 0x024
     - INT_STATUS
     - W1C
     - 0
     - [0] COUNT, [1] TIMER, [2] ERROR, [3] DROP
   * - 0x028
     - INT_ENABLE
     - RW
     - 0
     - [3:0]
   * - 0x030
     - RING_BASE_LO
     - RW
     - 0
     - [31:5] address bits [31:5], [4:0] read as zero. A write is refused
       while DMA_ENABLE is set or any burst is in flight in the cycle before
       the write completes. A burst is in
       flight from the cycle its AW or a W beat is presented until its
       response is taken or, for an OKAY taken while the DMA is not halted,
       until RING_WR has passed its report.
   * - 0x034
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] address bits [39:32]. A write is refused as for RING_BASE_LO.
   * - 0x038
     - RING_SIZE
     - RW
     - 16
     - [15:0] slots. A write is refused as for RING_BASE_LO, and so is a
       value below 2 or not above RING_WR and RING_RD.
   * - 0x03C
     - RING_WR
     - RO
     - 0
     - [15:0] hardware write slot
   * - 0x040
     - RING_RD
     - RW
     - 0
     - [15:0] software read slot. A value of RING_SIZE or more is refused.
   * - 0x044
     - COAL_COUNT
     - RW
     - 1
     - [15:0]
   * - 0x048
     - COAL_TIMER
     - RW
     - 0
     - [31:0] cycles
   * - 0x04C
     - REPORTS
     - RO
     - 0
     - Reports that RING_WR has passed. A report written again after an
       error counts once.
   * - 0x050
     - REPORT_DROPS
     - RW
     - 0
     - Reports dropped for a full ring. A write clears it.
   * - 0x060 + 4*k
     - PAIR_ORDER0 to PAIR_ORDER7
     - RW
     - 0
     - Beats of the pair of carriers 2k and 2k+1 that failed an order check
       (see Paired carriers). A write clears it.

Carrier c has a block of registers at ``0x100 + 0x40*c``.

.. list-table:: Carrier registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CFG0
     - RW
     - 0x00001400
     - [0] ENABLE, [2:1] RATE (0 for 1.28, 1 for 2.56, 2 for 5.12 Mcps),
       [4:3] NW (0 for 1024, 1 for 2048, 2 for 4096), [6:5] M (0 for 128, 1
       for 256, 2 for 512), [11:7] R, [15:12] N_MD, [16] PAIR (see Paired
       carriers)
   * - 0x04
     - CFG1
     - RW
     - 0x00503030
     - [7:0] XI_CPRE (4.4), [15:8] XI_CUW (4.4), [23:16] AGC_TARGET (4.4),
       [24] AGC_FREEZE
   * - 0x08
     - CFG2
     - RW
     - 0x00001000
     - [15:0] AGC_GAIN_INIT (4.12), [27:16] WINDOW_OFFSET (chips)
   * - 0x0C
     - COMMIT
     - WO
     - 
     - [0] write 1 to commit
   * - 0x10
     - STATUS
     - RO
     - 0
     - [0] ACTIVE (enabled and running), [1] PENDING, [2] NOISE_VALID
   * - 0x14
     - NOISE
     - RO
     - 0
     - Noise estimate
   * - 0x18
     - GAIN
     - RO
     - 0
     - [15:0] current AGC gain
   * - 0x1C
     - ACTIVE_CFG0
     - RO
     - 0x00001400
     - CFG0 of the configuration in force
   * - 0x20
     - DETECTS
     - RW
     - 0
     - PTI endings
   * - 0x24
     - MDPS
     - RW
     - 0
     - MDP endings
   * - 0x28
     - REJECTS
     - RW
     - 0
     - Reject endings of every reason (missed, running, timeout,
       reconfigured, disabled, duplicate, displaced and near-far)
   * - 0x2C
     - DROPPED_HYPS
     - RW
     - 0
     - Hypotheses not searched by their deadline (per pass, 48 or 32 each, 192
       for a dropped job) and verification blocks lost (one each). A pass
       under way at the deadline runs to its end and is not counted.
   * - 0x30
     - DROPPED_CANDS
     - RW
     - 0
     - Candidates beyond eight per job, and candidates with no free context
   * - 0x34
     - DISCARDS
     - RW
     - 0
     - Beats taken while the carrier was not enabled
   * - 0x38
     - OVERFLOWS
     - RW
     - 0
     - Ring writes over a chip still needed
   * - 0x3C
     - CFG3
     - RW
     - 0x00000030
     - [7:0] XI_VER (4.4), the threshold factor of a verification word's Cpre
       statistic, [27:16] NEARFAR (units of 2^-12), the near-far ratio of the
       search threshold and of the near-far check, 0 to turn both off

Counters are 32 bits and wrap. Any write clears a counter. When a write and an
increment meet in one cycle, the counter takes the increment's amount.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Write-one-to-clear of an ERROR or INT_STATUS.DROP bit and a new event
       of that bit in one cycle
     - The bit stays set.
   * - Counter clear and increment in one cycle
     - The counter holds the increment.
   * - COMMIT write and the carrier's slot boundary
     - A COMMIT write that completes no later than one cycle after the edge
       that takes the carrier's boundary beat (the beat that completes the
       chip before the slot start) takes effect at that slot boundary. One
       that completes later takes effect at the following one.
   * - Frame tick and a pending commit's slot boundary in one cycle
     - The commit takes effect, and the tick anchors the restarted carrier:
       slot 0 starts WINDOW_OFFSET chips later.
   * - GOLD_CODE write while an enabled carrier has a commit pending
     - The code restart keeps the commit pending, and it takes effect at the
       restarted carrier's first slot boundary (``top_code_pending``).
   * - RING_RD write and a report issue in one cycle
     - The full check uses RING_RD before the write.
   * - Ingress write, verification fetch and search fetch to the sample
       memory
     - Served in that order, one a cycle. The ingress is never held.
   * - Two endings in one cycle
     - The controller hands them to the estimator one at a time. The order
       of reports from endings in the same cycle is free.
   * - A candidate and a context ending at the same position in one cycle
     - Order free: the candidate is suppressed either by the live context or by
       its tombstone. A running reject (controller rule 2) leaves no
       tombstone, and its ending always comes before the ownership check of a
       candidate at its cell from the search of the same word period (see
       the controller rules of doc/algorithm.rst).
   * - A context created, ended or given a new Cpre level within 256 cycles
       before a search job of its carrier takes its thresholds (at its first
       statistic)
     - Order free: Lmax of the job (the search threshold) counts the change or
       not.
   * - A frame tick that drops a search job and the start of the carrier's
       next job in one cycle
     - Order free: the job's Tprev is 0 or the Tjob of the carrier's job that
       completed last.
   * - Two word ends of contexts within 192 half-chips of each other on one
       carrier
     - Order free: the near-far check between them can end either one, as
       the convergence check can.

Paired carriers
---------------

A user beam received on two polarizations can be taken on carriers 2k and
2k+1 as one pair. Carrier 2k is the primary and carrier 2k+1 the secondary.
Each branch keeps a stream, a ring and an AGC, and the search and
verification add the two branches' DPDI sums as the algorithm specification
describes. A pair therefore has one configuration, one slot timing, one
noise estimate, one set of contexts and one stream of reports, and all of
them are the primary's.

Registers
~~~~~~~~~

Pairs are controlled and observed through CFG0.PAIR, PAIR_ORDER0 to
PAIR_ORDER7 and ERROR.PAIR_ORDER in the register map. PAIR set in the
configuration in force of carrier 2k pairs it with carrier 2k+1 as its
secondary, and ACTIVE_CFG0[16] shows it. Every shadow CFG0 stores PAIR, but a
commit of an odd carrier with PAIR set is refused (see Refused commits).
PAIR_ORDERk counts the beats of the pair of carriers 2k and 2k+1 that failed
an order check, and each of those beats sets ERROR.PAIR_ORDER. PAIR_ORDER0 to
PAIR_ORDER7 follow the counter rules of the register map, so they are 32 bits
wide, wrap, and are cleared by any write. Like every ERROR bit,
ERROR.PAIR_ORDER sets INT_STATUS.ERROR while it is set.

Forming and ending a pair
~~~~~~~~~~~~~~~~~~~~~~~~~

You form a pair by setting PAIR in the shadow CFG0 of the primary and
committing the primary. PAIR is shadowed, checked, admitted and committed
like every other field, and a commit whose configuration has PAIR set is
called a pairing commit. While the pair is in force the secondary follows
the primary's configuration in force in every field, ENABLE included, and
its own CFG0 to CFG3 are not used. You can still write them. They keep what
you write and read it back, and the secondary's next commit after the pair
ends uses them. A pairing commit of a pair already in force restarts the
pair with the new configuration. You end the pair by committing the primary
with PAIR clear.

A commit that forms or ends a pair restarts both carriers, each at the time
given under Sample order below. At its restart a carrier's pending search
job and verification blocks are discarded, its ring, chip count, AGC and
noise estimate restart, and its live contexts end as rejects (reconfigured,
or disabled when the configuration that follows disables the carrier).
Forming a pair therefore ends the live contexts of both single carriers,
each counted in its own REJECTS, and ending it ends the pair's contexts,
which belong to the primary.

When an unpairing commit takes effect, the primary runs on alone with its
new configuration. The secondary is disabled, its configuration in force
becomes the reset configuration (ACTIVE_CFG0 reads 0x00001400), and it stays
disabled until you commit it with a configuration of its own.

While the pair is in force, the secondary's registers read as follows.
ACTIVE_CFG0 reads the primary's ACTIVE_CFG0, PAIR included, so
ACTIVE_CFG0[16] set on an odd carrier marks a secondary. STATUS.ACTIVE is
set while the pair runs. STATUS.PENDING stays clear, because its own commits
are refused. NOISE and STATUS.NOISE_VALID read zero, because the pair's
noise estimate is the primary's. GAIN reads the secondary's AGC gain.

Refused commits
~~~~~~~~~~~~~~~

Each commit in the table below is refused as an illegal configuration. The
COMMIT write completes normally, ERROR.CONFIG is set, ERROR.ADMISSION is
not, and the configuration in force and STATUS.PENDING do not change.

.. list-table:: Commits refused for pairing
   :header-rows: 1

   * - Commit
     - Refused while
   * - Any commit of carrier 2k+1
     - ACTIVE_CFG0[16] of carrier 2k or of carrier 2k+1 reads 1, or carrier
       2k has a pairing commit pending
   * - A pairing commit of carrier 2k
     - STATUS.PENDING of carrier 2k+1 is set
   * - A commit of carrier 2k+1 whose CFG0 has PAIR set
     - Always

A commit is pending from the edge at which it is admitted until the edge at
which it takes effect, and STATUS.PENDING shows exactly this interval. The
check is made during the COMMIT write, against the state of the other
carrier at that time, and never again at a slot boundary. The secondary's
ACTIVE_CFG0 keeps PAIR from its restart into the pair until its restart out
of it, so a commit of the secondary is also refused in the short time
between the two carriers' restarts, whichever way the pair is changing.

Take a secondary with a commit of its own pending, due to take effect at its
slot boundary Bs, and a pairing commit of the primary, due at the primary's
slot boundary Bp. If you write the pairing commit before Bs, it is refused,
whether Bs comes before Bp or after it, because the secondary's commit is
pending when the check is made. If you write it after Bs, once the
secondary's STATUS.PENDING reads 0, it is admitted (subject to the other
checks), whether the secondary's commit enabled it, changed it or disabled
it. In the other order, once the pairing commit is pending, every commit of
the secondary is refused until the pair has ended. A pairing commit and a
commit of the secondary are therefore never pending together.

Sample order
~~~~~~~~~~~~

The secondary's sample n must come from the same instant as the primary's
sample n. The upstream must therefore deliver the beats of a pair
alternately: the primary's beat of a sample instant, then the secondary's
beat of the same instant, then the primary's beat of the next instant. Beats
of other carriers can come between them, and the two beats of one instant
need not be adjacent. The order must hold from before you write a pairing
commit until the secondary's ACTIVE_CFG0[16] reads 0 after the unpairing
commit. A time-multiplexed source that emits the carriers in ascending order
meets it.

Every restart of a pair while CTRL.ENABLE is set takes effect for the
primary just after one of its own beats, the restart beat, and for the
secondary just after its next beat, which is the secondary's beat of the
same instant. Both branches then start from the next instant. The restart
beat is the first beat of the primary taken at or after the cause's edge in
the table below, so a cause whose edge is not that of a primary beat waits
for the next one. Causes that wait together make one restart.

.. list-table:: Restart causes of a pair
   :header-rows: 1

   * - Cause
     - Cause's edge
   * - A commit of an enabled pair, or of an enabled primary that pairs
     - The primary's slot boundary, so the restart beat is the primary's
       beat that completes the chip before its next slot start
   * - A commit of a disabled pair, or of a disabled primary that pairs
     - The edge that completes the COMMIT write
   * - Setting CTRL.ENABLE
     - The edge that completes the CTRL write
   * - A GOLD_CODE write
     - The edge that completes the GOLD_CODE write

The restart beat is the last beat of the primary's run that the restart
ends, and the secondary's beat that follows it is the last of the
secondary's. With CTRL.ENABLE clear no carrier runs, so a commit of a pair
takes effect for both carriers in the next cycle, as for a single carrier.
Clearing CTRL.ENABLE stops both carriers of a pair in the next cycle, as it
stops every carrier, and a restart of the secondary that is still waiting
for its beat takes effect with it.

A pair has one slot timing, the primary's. A frame tick anchors both
branches at the chip that the primary is filling, and the secondary takes
the same anchor whatever chip it is filling itself. A tick between the
primary's and the secondary's beat of one instant therefore gives both the
same slots. A tick taken at the same edge as a beat is applied before that
beat, as it is for a single carrier. Whether the tick drops the pair's
search job is decided on the primary's slot timing.

Order checks
~~~~~~~~~~~~

The ingress checks the order of a pair's beats with the state below. Each
beat of carrier 2k or 2k+1 runs one of the two steps. A reset clears
``checking`` and ``secondary_waits``. The pair runs after a restart when
PAIR and ENABLE are in force on the primary and CTRL.ENABLE is set. Clearing
CTRL.ENABLE clears ``checking``, and ``secondary_waits`` with it because the
secondary's waiting restart then takes effect.

.. code-block:: text

   beat of the primary:
       fail = checking and last == PRIMARY
       last = PRIMARY
       if this is the restart beat:
           checking        = the pair runs after the restart
           n_p             = 0
           secondary_waits = 1
       else:
           n_p = n_p + 1

   beat of the secondary:
       fail = checking and last == SECONDARY
       last = SECONDARY
       if secondary_waits:
           n_s             = 0
           secondary_waits = 0
       else:
           n_s = n_s + 1
       fail = fail or (checking and n_s != n_p)

The first test is the alternation check, and it counts the second of two
beats of one carrier with no beat of the other between them. The second test
is the equal-count check, and it counts a secondary beat after which the
branches have taken different numbers of samples since their restarts. The
restart beats themselves are not samples of the new run. A beat with fail
set is still written to its ring like any other beat. It adds one to
PAIR_ORDERk and sets ERROR.PAIR_ORDER, once even when it fails both checks.
ERROR.PAIR_ORDER stays set until you write one to it.

The block never realigns a pair by itself. A beat that the upstream loses or
repeats leaves the branches a sample apart, and every later secondary beat
then fails the equal-count check until the pair restarts. When you see
ERROR.PAIR_ORDER, commit the primary again (with the same configuration) to
realign it at its next slot boundary. Any other restart of the pair realigns
it too.

The table gives one sequence after a restart beat P0, with Pn and Sn the
primary's and the secondary's beats of instant n. P3 arrives ahead of S2,
and PAIR_ORDERk ends at 3. The samples stay aligned, so the pair needs no
new commit. Had S2 been lost instead, P3 would still add one, and so would
S3 and every later secondary beat.

.. list-table:: Order checks after a restart beat P0
   :header-rows: 1

   * - Beat
     - n_p
     - n_s
     - Counted
   * - S0
     - 0
     - 0
     - No
   * - P1
     - 1
     - 0
     - No
   * - S1
     - 1
     - 1
     - No
   * - P2
     - 2
     - 1
     - No
   * - P3
     - 3
     - 1
     - Yes, alternation
   * - S2
     - 3
     - 2
     - Yes, equal count
   * - S3
     - 3
     - 3
     - Yes, alternation
   * - P4
     - 4
     - 3
     - No
   * - S4
     - 4
     - 4
     - No

Counters and reports
~~~~~~~~~~~~~~~~~~~~

Every count that belongs to the beam is kept on the primary, and each
carrier keeps the counts of the stream and ring that it carries.

.. list-table:: Carrier registers of a pair
   :header-rows: 1

   * - Register
     - Primary 2k
     - Secondary 2k+1
   * - DETECTS, MDPS, REJECTS
     - Endings of the pair's contexts
     - Unchanged while paired
   * - DROPPED_HYPS
     - The pair's hypotheses (48 or 32 for a pass pair not started by
       ``2 * N_W + 306`` cycles before the job's deadline, 192 for a dropped
       job) and one for each lost verification block of either branch
     - Unchanged while paired
   * - DROPPED_CANDS
     - The pair's candidates beyond eight per job or without room for a
       context
     - Unchanged while paired
   * - DISCARDS
     - Beats of carrier 2k taken while the pair is not enabled
     - Beats of carrier 2k+1 taken while the pair is not enabled
   * - OVERFLOWS
     - Writes to the ring of carrier 2k over a chip still needed
     - Writes to the ring of carrier 2k+1 over a chip still needed
   * - GAIN
     - AGC gain of carrier 2k
     - AGC gain of carrier 2k+1

A report of a pair's context carries the primary's carrier number in word 0
[19:16] and sets the pair flag, word 0 bit 26. The flag is 0 in a report of
a single carrier. The noise estimate in word 5 is the pair's, and REPORTS
and REPORT_DROPS count a pair's reports like any other.

Admission of a pair
~~~~~~~~~~~~~~~~~~~

The admission check takes a pair as one carrier j of the primary's
configuration with Q_j doubled, and the secondary does not enter alone. A
pair thus charges the load of two carriers, and its blocking terms are those
of a job and a pass of both branches, because a pair's job cannot be set
aside between the two passes of a pass pair. A pairing commit is checked
with the secondary's configuration replaced by the pair, and an unpairing
commit with the secondary disabled.

Reset of a pair
~~~~~~~~~~~~~~~

A reset returns CFG0 and ACTIVE_CFG0 of every carrier to 0x00001400, so no
pair survives it, and it clears PAIR_ORDER0 to PAIR_ORDER7, ERROR.PAIR_ORDER
and the state of the order checks. No beat is taken in reset, so a reset
between the two beats of one instant leaves nothing to complete. The first
beats after reset reach single, disabled carriers and are discarded and
counted in DISCARDS. A read of PAIR_ORDERk in the first cycle after reset
returns 0.

Requests that meet on a pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - A restart cause while the secondary's restart waits for its beat
     - The cause waits for the next primary beat and gives a second
       restart.
   * - A GOLD_CODE write while an enabled pair has a commit pending
     - The code restart keeps the commit pending, also when its restart beat
       is the primary's slot boundary, and the commit takes effect at the
       restarted pair's first slot boundary.
   * - The COMMIT check of a carrier of a pair and a change, during the
       COMMIT write, of what it reads (STATUS.PENDING of the secondary,
       ACTIVE_CFG0[16] of either carrier)
     - Order free: the commit is refused or admitted. Either outcome keeps
       the pair whole, because the change has taken effect before the
       checked commit can.
