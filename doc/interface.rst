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
A write response that arrives with no burst outstanding (one that answers a
burst issued before the reset) is taken and ignored.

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
count from there. If the new slot 0 does not start exactly where the
carrier's next slot would have started, the search job of the slot in
progress is dropped, its 192 hypotheses are added to DROPPED_HYPS, and the
carrier's Tprev is cleared. Live contexts keep their positions in the sample
stream and are not affected.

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
above. Search and verification start no new work until the table is built.
Setting CTRL.ENABLE restarts every enabled carrier, and clearing it stops them
all (contexts end as disabled).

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
and collects the responses of the bursts still outstanding. RING_WR stays at
the first failed report. When software clears ERROR.AXI, the DMA issues again
from that report in order, rewriting any later report that had already been
written. Clearing DMA_ENABLE stops new bursts after the current one, and
reports wait in the block (up to 32 of them, after which the estimator and
then the controller stall).

Interrupt
---------

o_irq is high when ``INT_STATUS & INT_ENABLE`` is not zero, one cycle after
the cause.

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
access phase. A COMMIT write can take up to 64 wait states. PSLVERR is
returned with PREADY, and the transfer then changes nothing, for an unmapped
address, a write to a read-only register, a write with PSTRB not all ones, or
a write value that the register refuses (shown below).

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
     - 0x00010000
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
     - [0] ADMISSION, [1] AXI, [2] CONFIG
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
     - [31:5] address bits [31:5], [4:0] read as zero
   * - 0x034
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] address bits [39:32]
   * - 0x038
     - RING_SIZE
     - RW
     - 16
     - [15:0] slots. Below 2, not above RING_WR and RING_RD, or any write
       while DMA_ENABLE is set, is refused.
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
     - Reports written with OKAY
   * - 0x050
     - REPORT_DROPS
     - RW
     - 0
     - Reports dropped for a full ring. A write clears it.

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
       for 256, 2 for 512), [11:7] R, [15:12] N_MD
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
       for a dropped job) and verification blocks lost (one each)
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
   * - COMMIT and the carrier's slot boundary in one cycle
     - The commit takes effect at the following slot boundary.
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
       carrier due at the same chip
     - Order free: the near-far check between them can end either one, as
       the convergence check can.
