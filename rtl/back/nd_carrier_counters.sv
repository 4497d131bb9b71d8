// Carrier event counters

module nd_carrier_counters
  import nd_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    parameter  int unsigned NUM_COUNTERS = 7,
    parameter  int unsigned COUNT_W      = 32,
    parameter  int unsigned INDEX_W      = 3,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS),
    localparam int unsigned PAIRS        = CARRIERS / 2,
    localparam int unsigned PAIR_BITS    = $clog2(PAIRS) > 0 ? $clog2(PAIRS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  evt_t                      i_evt_pti,
    input  evt_t                      i_evt_mdp,
    input  evt_t                      i_evt_reject,
    input  evt_t                      i_evt_drop_hyp_s,
    input  evt_t                      i_evt_drop_hyp_v,
    input  evt_t                      i_evt_drop_cand_p,
    input  evt_t                      i_evt_drop_cand_c,
    input  evt_t                      i_evt_discard,
    input  evt_t                      i_evt_overflow,
    input  logic                      i_clear,
    input  logic      [CARRIER_W-1:0] i_clear_carrier,
    input  logic      [  INDEX_W-1:0] i_clear_index,
    input  pair_evt_t                 i_evt_pair,
    input  logic                      i_clear_pair,
    input  logic      [PAIR_BITS-1:0] i_clear_pair_index,
    output logic      [  COUNT_W-1:0] o_count           [CARRIERS][NUM_COUNTERS],
    output logic      [  COUNT_W-1:0] o_pair_count      [   PAIRS]
);

  localparam int unsigned AMOUNT_W = 9;

  // Counter order follows the register addresses from DETECTS
  typedef enum logic [INDEX_W-1:0] {
    CNT_DETECTS,
    CNT_MDPS,
    CNT_REJECTS,
    CNT_DROPPED_HYPS,
    CNT_DROPPED_CANDS,
    CNT_DISCARDS,
    CNT_OVERFLOWS
  } counter_e;

  // Index the counters by the low bits of the carrier, which folds the carriers above a reduced
  // size onto the lower ones
  logic [COUNT_W-1:0] count_r[CARRIERS][NUM_COUNTERS];

  // Amount of one event for one carrier
  function automatic logic [AMOUNT_W-1:0] event_amount(evt_t event_in,
                                                       logic [CARRIER_BITS-1:0] carrier);
    return (event_in.valid && event_in.carrier[CARRIER_BITS-1:0] == carrier) ?
        AMOUNT_W'(event_in.amount) : '0;
  endfunction

  // Add every source, a clear that meets an increment keeps the increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          count_r[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        logic [AMOUNT_W-1:0] amount[NUM_COUNTERS];
        amount[CNT_DETECTS] = event_amount(i_evt_pti, CARRIER_BITS'(c));
        amount[CNT_MDPS] = event_amount(i_evt_mdp, CARRIER_BITS'(c));
        amount[CNT_REJECTS] = event_amount(i_evt_reject, CARRIER_BITS'(c));
        amount[CNT_DROPPED_HYPS] = event_amount(i_evt_drop_hyp_s, CARRIER_BITS'(c)) +
            event_amount(i_evt_drop_hyp_v, CARRIER_BITS'(c));
        amount[CNT_DROPPED_CANDS] = event_amount(i_evt_drop_cand_p, CARRIER_BITS'(c)) +
            event_amount(i_evt_drop_cand_c, CARRIER_BITS'(c));
        amount[CNT_DISCARDS] = event_amount(i_evt_discard, CARRIER_BITS'(c));
        amount[CNT_OVERFLOWS] = event_amount(i_evt_overflow, CARRIER_BITS'(c));
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          if (i_clear && i_clear_carrier[CARRIER_BITS-1:0] == CARRIER_BITS'(c) && i_clear_index == INDEX_W'(k)) begin
            count_r[c][k] <= COUNT_W'(amount[k]);
          end else begin
            count_r[c][k] <= count_r[c][k] + COUNT_W'(amount[k]);
          end
        end
      end
    end
  end

  assign o_count = count_r;

  // Count beats of each pair that failed an order check, a clear that meets one keeps it
  logic [COUNT_W-1:0] pair_count_r[PAIRS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < PAIRS; k++) begin
        pair_count_r[k] <= '0;
      end
    end else begin
      for (int k = 0; k < PAIRS; k++) begin
        logic hit;
        hit = i_evt_pair.valid && fold_carrier(int'(i_evt_pair.pair), PAIRS) == k;
        if (i_clear_pair && i_clear_pair_index == PAIR_BITS'(k)) begin
          pair_count_r[k] <= COUNT_W'(hit);
        end else begin
          pair_count_r[k] <= pair_count_r[k] + COUNT_W'(hit);
        end
      end
    end
  end

  assign o_pair_count = pair_count_r;

`ifndef SYNTHESIS
  // Check the clear names a counter
  a_clear_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> 32'(i_clear_index) < NUM_COUNTERS);
`endif

endmodule
