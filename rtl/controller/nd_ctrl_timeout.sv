// Context timeout

module nd_ctrl_timeout
  import nd_pkg::*;
#(
    parameter int unsigned CONTEXTS = NUM_CTX,
    parameter int unsigned TIMER_W = nd_controller_pkg::TIME_W,
    parameter int unsigned CHIP_SHIFT_MIN = 10,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_arm_valid,
    input  logic [  CTX_BITS-1:0] i_arm_ctx,
    input  logic [       R_W-1:0] i_arm_words,
    input  nw_e                   i_arm_nw,
    input  logic [CAPACITY_W-1:0] i_arm_cpc,
    input  logic [  CONTEXTS-1:0] i_live,
    output logic                  o_expire_valid,
    output logic [  CTX_BITS-1:0] o_expire_ctx
);

  localparam int unsigned LEN_W = R_W + CHIP_SHIFT_MIN + 2;
  localparam int unsigned CYCLES_W = LEN_W + CAPACITY_W;

  // Each context is compared once a scan round, in the cycles whose low bits match its slot, so
  // a deadline rounded up to that slot keeps only the bits above the scan index
  localparam int unsigned SCAN_BITS = CTX_BITS;
  localparam int unsigned STAMP_W = TIMER_W - SCAN_BITS;

  // The deadline leads the bound by one scan round and the three pipeline cycles, so a context
  // ends between 64 cycles before its bound and the bound itself.
  localparam int unsigned LEAD = CONTEXTS + 3;

  logic [TIMER_W-1:0] cycle_r;
  logic [TIMER_W-1:0] cycle_lead_r;

  logic arm1_valid_r;
  logic [CTX_BITS-1:0] arm1_ctx_r;
  logic [LEN_W-1:0] arm1_len_r;
  logic [CAPACITY_W-1:0] arm1_cpc_r;
  logic arm2_valid_r;
  logic [CTX_BITS-1:0] arm2_ctx_r;
  logic [CYCLES_W-1:0] arm2_cycles_r;

  logic [SCAN_BITS-1:0] arm2_round;
  logic [TIMER_W-1:0] arm2_rounded;
  logic [STAMP_W-1:0] deadline_r[CONTEXTS];
  logic [CONTEXTS-1:0] armed_r;

  logic [CTX_BITS-1:0] scan;
  logic scan1_armed_r;
  logic [CTX_BITS-1:0] scan1_ctx_r;
  logic [STAMP_W-1:0] scan1_deadline_r;
  logic scan2_expired_r;
  logic [CTX_BITS-1:0] scan2_ctx_r;
  logic [STAMP_W-1:0] scan_diff;

  // Count cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r      <= '0;
      cycle_lead_r <= TIMER_W'(0) - TIMER_W'(LEAD);
    end else begin
      cycle_r      <= cycle_r + 1'b1;
      cycle_lead_r <= cycle_lead_r + 1'b1;
    end
  end

  // Scale the word count to chips, then to cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm1_valid_r <= 1'b0;
      arm2_valid_r <= 1'b0;
    end else begin
      arm1_valid_r <= i_arm_valid;
      arm2_valid_r <= arm1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    arm1_ctx_r    <= i_arm_ctx;
    arm1_len_r    <= LEN_W'(i_arm_words) << (CHIP_SHIFT_MIN + 32'(i_arm_nw));
    arm1_cpc_r    <= i_arm_cpc;
    arm2_ctx_r    <= arm1_ctx_r;
    arm2_cycles_r <= CYCLES_W'(arm1_len_r) * CYCLES_W'(arm1_cpc_r);
  end

  // Round the deadline up to the next compare of the context, which falls in the cycles whose
  // low bits are one past its number. The cycle count is a multiple of 2**CHIP_SHIFT_MIN, so the
  // rounding fills its low bits without an add.
  assign arm2_round   = ~SCAN_BITS'(arm2_ctx_r + 1'b1);
  assign arm2_rounded = TIMER_W'(arm2_cycles_r) | TIMER_W'(arm2_round);

  // Store the deadline
  always_ff @(posedge i_clk) begin
    if (arm2_valid_r) begin
      deadline_r[arm2_ctx_r] <= STAMP_W'((cycle_lead_r + arm2_rounded) >> SCAN_BITS);
    end
  end

  // Track armed contexts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        if (i_arm_valid && i_arm_ctx == CTX_BITS'(i)) begin
          armed_r[i] <= 1'b0;
        end else if (arm2_valid_r && arm2_ctx_r == CTX_BITS'(i)) begin
          armed_r[i] <= 1'b1;
        end else if (o_expire_valid && o_expire_ctx == CTX_BITS'(i)) begin
          armed_r[i] <= 1'b0;
        end
      end
    end
  end

  // Scan the contexts in the order of the low cycle bits
  assign scan = cycle_r[SCAN_BITS-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan1_armed_r   <= 1'b0;
      scan2_expired_r <= 1'b0;
    end else begin
      scan1_armed_r   <= armed_r[scan];
      scan2_expired_r <= scan1_armed_r && !scan_diff[STAMP_W-1];
    end
  end

  // Read and compare one deadline a cycle
  assign scan_diff = cycle_r[TIMER_W-1:SCAN_BITS] - scan1_deadline_r;

  always_ff @(posedge i_clk) begin
    scan1_ctx_r      <= scan;
    scan1_deadline_r <= deadline_r[scan];
    scan2_ctx_r      <= scan1_ctx_r;
  end

  // Expire a context still armed and live
  assign o_expire_valid = scan2_expired_r && armed_r[scan2_ctx_r] && i_live[scan2_ctx_r];
  assign o_expire_ctx   = scan2_ctx_r;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Check parameters, and that the longest timeout stays below half the timer range
  initial begin
    assert (CONTEXTS >= 2 && CONTEXTS == 2 ** SCAN_BITS && CHIP_SHIFT_MIN >= SCAN_BITS &&
            TIMER_W > SCAN_BITS + 1)
    else $fatal(1, "nd_ctrl_timeout: bad parameters");
    assert ((64'(1) << (TIMER_W - 1)) > nd_controller_pkg::TIMEOUT_MAX)
    else $fatal(1, "nd_ctrl_timeout: timer too narrow for the longest timeout");
  end
`endif

  // Check arming a context that is not live
  a_arm_free :
  assert property (@(posedge i_clk) !i_rst_n || !i_arm_valid || !i_live[i_arm_ctx]);

  // Check an expiry hits an armed context
  a_expire_armed :
  assert property (@(posedge i_clk) !i_rst_n || !o_expire_valid || armed_r[o_expire_ctx]);
`endif

endmodule
