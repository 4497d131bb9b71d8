// Ownership scan for the peak manager

module nd_peak_own
  import nd_pkg::*;
  import nd_peak_pkg::*;
#(
    parameter  int unsigned ENTRIES = OWN_ENTRIES,
    localparam int unsigned SCAN    = ENTRIES / GROUPS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input logic                  i_slot,
    input logic [     HYP_W-1:0] i_h,
    input logic [           1:0] i_group,
    input logic [HALF_POS_W-1:0] i_pos,
    input logic [HALF_POS_W-1:0] i_mask,
    input logic [ CARRIER_W-1:0] i_carrier,

    input own_t i_own[ENTRIES],

    output logic [LANES-1:0]                o_own,
    output logic [LANES-1:0][OWN_IDX_W-1:0] o_own_idx
);

  localparam int unsigned OWN_AGES = 3;
  localparam int unsigned OWN_DIST = 2;

  typedef struct packed {
    logic                 hit;
    logic [OWN_IDX_W-1:0] idx;
  } own_sig_t;

  // Register the hypothesis position
  logic                  p_valid_r;
  logic                  p_slot_r;
  logic [     HYP_W-1:0] p_h_r;
  logic [           1:0] p_group_r;
  logic [HALF_POS_W-1:0] p_pos_r;
  logic [HALF_POS_W-1:0] p_mask_r;
  logic [ CARRIER_W-1:0] p_carrier_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p_valid_r <= 1'b0;
    else p_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    p_slot_r    <= i_slot;
    p_h_r       <= i_h;
    p_group_r   <= i_group;
    p_pos_r     <= i_pos & i_mask;
    p_mask_r    <= i_mask;
    p_carrier_r <= i_carrier;
  end

  // Match one quarter of the table by circular distance
  logic [SCAN-1:0] match;
  logic [HALF_POS_W-1:0] distance[SCAN];

  always_comb begin
    for (int e = 0; e < SCAN; e++) begin
      distance[e] = (i_own[SCAN*p_group_r+e].pos - p_pos_r) & p_mask_r;
      match[e] = i_own[SCAN*p_group_r+e].valid &&
          i_own[SCAN*p_group_r+e].carrier == p_carrier_r &&
          (distance[e] <= HALF_POS_W'(OWN_DIST) || distance[e] >= p_mask_r - HALF_POS_W'(OWN_DIST - 1));
    end
  end

  logic             m_valid_r;
  logic             m_slot_r;
  logic [HYP_W-1:0] m_h_r;
  logic [      1:0] m_group_r;
  logic [ SCAN-1:0] m_match_r;
  logic [SIG_W-1:0] m_sig_r   [SCAN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) m_valid_r <= 1'b0;
    else m_valid_r <= p_valid_r;
  end

  always_ff @(posedge i_clk) begin
    m_slot_r  <= p_slot_r;
    m_h_r     <= p_h_r;
    m_group_r <= p_group_r;
    m_match_r <= match;
    for (int e = 0; e < SCAN; e++) m_sig_r[e] <= i_own[SCAN*p_group_r+e].sig;
  end

  // Find the lowest matching entry of each signature
  own_sig_t found[NUM_SIGS];

  always_comb begin
    for (int s = 0; s < NUM_SIGS; s++) begin
      found[s] = '0;
      for (int e = SCAN - 1; e >= 0; e--) begin
        if (m_match_r[e] && m_sig_r[e] == SIG_W'(s)) begin
          found[s].hit = 1'b1;
          found[s].idx = OWN_IDX_W'(SCAN * m_group_r + e);
        end
      end
    end
  end

  logic                 f_valid_r;
  logic                 f_slot_r;
  // Read only by the order assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [HYP_W-1:0] f_h_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [      1:0] f_group_r;
  own_sig_t             f_found_r [NUM_SIGS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) f_valid_r <= 1'b0;
    else f_valid_r <= m_valid_r;
  end

  always_ff @(posedge i_clk) begin
    f_slot_r  <= m_slot_r;
    f_h_r     <= m_h_r;
    f_group_r <= m_group_r;
    f_found_r <= found;
  end

  // Gather the four quarters of one hypothesis
  own_sig_t acc_r[NUM_JOB_STATES][NUM_SIGS];
  own_sig_t hist_r[NUM_JOB_STATES][OWN_AGES][NUM_SIGS];
  own_sig_t acc_now[NUM_SIGS];

  always_comb begin
    for (int s = 0; s < NUM_SIGS; s++) begin
      if (f_group_r == 2'd0 || !acc_r[f_slot_r][s].hit) acc_now[s] = f_found_r[s];
      else acc_now[s] = acc_r[f_slot_r][s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (f_valid_r) begin
      acc_r[f_slot_r] <= acc_now;
      if (f_group_r == 2'd3) begin
        hist_r[f_slot_r][0] <= acc_now;
        for (int k = 1; k < OWN_AGES; k++) hist_r[f_slot_r][k] <= hist_r[f_slot_r][k-1];
      end
    end
  end

  // Hand over the decided hypothesis, three behind the scan
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      o_own[i]     <= hist_r[f_slot_r][OWN_AGES-1][LANES*f_group_r+i].hit;
      o_own_idx[i] <= hist_r[f_slot_r][OWN_AGES-1][LANES*f_group_r+i].idx;
    end
  end

`ifndef SYNTHESIS
  // Quarters of one hypothesis arrive in order
  a_quarter_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_valid_r && m_valid_r && m_slot_r == f_slot_r && m_group_r != 2'd0 |->
      m_group_r == f_group_r + 2'd1 && m_h_r == f_h_r);
`endif

endmodule
