// Timeout bound proof harness

module fm_timeout
  import nd_pkg::*;
#(
    parameter  int unsigned CONTEXTS = 4,
    parameter  int unsigned TIMER_W  = 8,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_arm_valid,
    input logic [  CTX_BITS-1:0] i_arm_ctx,
    input logic [       R_W-1:0] i_arm_words,
    input nw_e                   i_arm_nw,
    input logic [CAPACITY_W-1:0] i_arm_cpc,
    input logic [  CONTEXTS-1:0] i_end
);

  // The shortest word must cover the scan index bits that the deadline rounding drops
  localparam int unsigned CHIP_SHIFT_MIN = 2;
  localparam int unsigned SCAN_BITS = CTX_BITS;
  localparam int unsigned STAMP_W = TIMER_W - SCAN_BITS;

  logic started_r = 1'b0;
  logic [CONTEXTS-1:0] live_r;
  logic [TIMER_W-1:0] age_r[CONTEXTS];
  logic [TIMER_W-1:0] bound_r[CONTEXTS];
  logic expire_valid;
  logic [CTX_BITS-1:0] expire_ctx;
  logic over;
  logic early;

  nd_ctrl_timeout #(
      .CONTEXTS      (CONTEXTS),
      .TIMER_W       (TIMER_W),
      .CHIP_SHIFT_MIN(CHIP_SHIFT_MIN)
  ) u_timeout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arm_valid   (i_arm_valid),
      .i_arm_ctx     (i_arm_ctx),
      .i_arm_words   (i_arm_words),
      .i_arm_nw      (i_arm_nw),
      .i_arm_cpc     (i_arm_cpc),
      .i_live        (live_r),
      .o_expire_valid(expire_valid),
      .o_expire_ctx  (expire_ctx)
  );

  // Start from reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Model the owner of each context: armed, ended by expiry or by another rule
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      for (int i = 0; i < CONTEXTS; i++) begin
        if (i_arm_valid && i_arm_ctx == CTX_BITS'(i)) begin
          live_r[i] <= 1'b1;
          age_r[i] <= TIMER_W'(1);
          bound_r[i] <= TIMER_W'((32'(i_arm_words) << (CHIP_SHIFT_MIN + 32'(i_arm_nw))) *
              32'(i_arm_cpc));
        end else if ((expire_valid && expire_ctx == CTX_BITS'(i)) || i_end[i]) begin
          live_r[i] <= 1'b0;
        end else if (live_r[i]) begin
          age_r[i] <= age_r[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    over = 1'b0;
    for (int i = 0; i < CONTEXTS; i++) begin
      if (live_r[i] && age_r[i] > bound_r[i]) over = 1'b1;
    end
    early = expire_valid && (age_r[expire_ctx] + TIMER_W'(CONTEXTS) < bound_r[expire_ctx]);
  end

  // Constrain the arming to legal configurations of a free context
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  assume property (@(posedge i_clk) !i_arm_valid || !live_r[i_arm_ctx]);
  assume property (@(posedge i_clk) !i_arm_valid || (i_arm_words >= 5 && i_arm_words <= 17));
  assume property (@(posedge i_clk) !i_arm_valid || i_arm_nw == NW_1024);
  assume property (@(posedge i_clk) !i_arm_valid || i_arm_cpc == 16'd1);

  // State how the deadline, the arm pipeline and the scan follow each live context, so that the
  // bound is inductive
  localparam int unsigned LEAD = CONTEXTS + 3;
  logic [CONTEXTS-1:0] inv_ok;
  logic lead_ok;
  logic scan_ok;
  logic [1:0] settled_r;
  logic stage_ok;
  logic [STAMP_W-1:0] stage_diff;
  logic [TIMER_W-1:0] stage_cycle;
  logic [SCAN_BITS-1:0] round[CONTEXTS];
  logic [TIMER_W-1:0] deadline[CONTEXTS];

  // Count the cycles since reset, the scan stages are not reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != 2'd3) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  // Form each deadline in cycles, rounded up to the cycles that compare the context
  always_comb begin
    for (int i = 0; i < CONTEXTS; i++) begin
      round[i] = SCAN_BITS'(i + 1);
      round[i] = ~round[i];
      deadline[i] = u_timeout.cycle_r - age_r[i] + TIMER_W'(2) - TIMER_W'(LEAD) + bound_r[i] +
          TIMER_W'(round[i]);
    end
  end

  always_comb begin
    lead_ok = u_timeout.cycle_lead_r == u_timeout.cycle_r - TIMER_W'(LEAD);
    scan_ok = u_timeout.scan1_ctx_r == u_timeout.scan - 1'b1 &&
        u_timeout.scan2_ctx_r == u_timeout.scan - 2'd2;
    stage_cycle = u_timeout.cycle_r - 1'b1;
    stage_diff = stage_cycle[TIMER_W-1:SCAN_BITS] - u_timeout.deadline_r[u_timeout.scan2_ctx_r];
    stage_ok = (!(u_timeout.scan1_armed_r && u_timeout.armed_r[u_timeout.scan1_ctx_r]) ||
        u_timeout.scan1_deadline_r == u_timeout.deadline_r[u_timeout.scan1_ctx_r]) &&
        (!(u_timeout.scan2_expired_r && u_timeout.armed_r[u_timeout.scan2_ctx_r]) ||
        !stage_diff[STAMP_W-1]);
    for (int i = 0; i < CONTEXTS; i++) begin
      inv_ok[i] = !live_r[i] ||
          (bound_r[i] >= TIMER_W'(20) && bound_r[i] <= TIMER_W'(68) && age_r[i] >= TIMER_W'(1));
      if (live_r[i] && u_timeout.armed_r[i]) begin
        inv_ok[i] &= u_timeout.deadline_r[i] == STAMP_W'(deadline[i] >> SCAN_BITS);
      end else if (live_r[i]) begin
        inv_ok[i] &= (u_timeout.arm1_valid_r && u_timeout.arm1_ctx_r == CTX_BITS'(i) &&
            age_r[i] == TIMER_W'(1) &&
            bound_r[i] == TIMER_W'(32'(u_timeout.arm1_len_r) * 32'(u_timeout.arm1_cpc_r))) ||
            (u_timeout.arm2_valid_r && u_timeout.arm2_ctx_r == CTX_BITS'(i) &&
            age_r[i] == TIMER_W'(2) && bound_r[i] == TIMER_W'(u_timeout.arm2_cycles_r));
      end
    end
  end

  a_lead :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || lead_ok);
  a_scan :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || settled_r < 2'd2 || scan_ok);
  a_stage :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || settled_r < 2'd3 || stage_ok);
  a_follow :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || &inv_ok);

  // Prove the bound and that no context ends early
  a_bound :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !over);
  a_not_early :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || !early);

endmodule
