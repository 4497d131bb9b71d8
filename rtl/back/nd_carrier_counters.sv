// Carrier event counters

module nd_carrier_counters
  import nd_pkg::*;
#(
    parameter int unsigned NUM_COUNTERS = 7,
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned INDEX_W = 3
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  evt_t                 i_evt_pti,
    input  evt_t                 i_evt_mdp,
    input  evt_t                 i_evt_reject,
    input  evt_t                 i_evt_drop_hyp_s,
    input  evt_t                 i_evt_drop_hyp_v,
    input  evt_t                 i_evt_drop_cand_p,
    input  evt_t                 i_evt_drop_cand_c,
    input  evt_t                 i_evt_discard,
    input  evt_t                 i_evt_overflow,
    input  logic                 i_clear,
    input  logic [CARRIER_W-1:0] i_clear_carrier,
    input  logic [  INDEX_W-1:0] i_clear_index,
    output logic [  COUNT_W-1:0] o_count          [NUM_CARRIERS][NUM_COUNTERS]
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

  logic [COUNT_W-1:0] count_r[NUM_CARRIERS][NUM_COUNTERS];

  // Amount of one event for one carrier
  function automatic logic [AMOUNT_W-1:0] event_amount(evt_t event_in,
                                                       logic [CARRIER_W-1:0] carrier);
    return (event_in.valid && event_in.carrier == carrier) ? AMOUNT_W'(event_in.amount) : '0;
  endfunction

  // Single increment of one event for one carrier
  function automatic logic event_hit(logic valid, logic [CARRIER_W-1:0] event_carrier,
                                     logic [CARRIER_W-1:0] carrier);
    return valid && event_carrier == carrier;
  endfunction

  // Add one through a ripple carry, which is far smaller than the prefix adder that synthesis
  // builds for a plus sign and still settles within the cycle at 32 bits.
  function automatic logic [COUNT_W-1:0] increment(logic [COUNT_W-1:0] value, logic carry_in);
    logic [COUNT_W-1:0] result;
    logic carry;
    carry = carry_in;
    for (int b = 0; b < COUNT_W; b++) begin
      result[b] = value[b] ^ carry;
      carry = carry & value[b];
    end
    return result;
  endfunction

  // Add every source, a clear that meets an increment keeps the increment
  // Only the search drops and the peak manager's candidate drops carry an amount above one. The
  // other counters take a single increment, so their amount field is not read and each counter
  // needs an incrementer instead of an adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          count_r[c][k] <= '0;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        logic hit[NUM_COUNTERS];
        logic [AMOUNT_W-1:0] hyp_amount;
        logic [AMOUNT_W-1:0] cand_amount;
        logic [COUNT_W-1:0] base[NUM_COUNTERS];
        hit[CNT_DETECTS] = event_hit(i_evt_pti.valid, i_evt_pti.carrier, CARRIER_W'(c));
        hit[CNT_MDPS] = event_hit(i_evt_mdp.valid, i_evt_mdp.carrier, CARRIER_W'(c));
        hit[CNT_REJECTS] = event_hit(i_evt_reject.valid, i_evt_reject.carrier, CARRIER_W'(c));
        hit[CNT_DROPPED_HYPS] = 1'b0;
        hit[CNT_DROPPED_CANDS] = 1'b0;
        hit[CNT_DISCARDS] = event_hit(i_evt_discard.valid, i_evt_discard.carrier, CARRIER_W'(c));
        hit[CNT_OVERFLOWS] = event_hit(i_evt_overflow.valid, i_evt_overflow.carrier, CARRIER_W'(c));
        hyp_amount = event_amount(i_evt_drop_hyp_s, CARRIER_W'(c)) +
            AMOUNT_W'(event_hit(i_evt_drop_hyp_v.valid, i_evt_drop_hyp_v.carrier, CARRIER_W'(c)));
        cand_amount = event_amount(i_evt_drop_cand_p, CARRIER_W'(c)) +
            AMOUNT_W'(event_hit(i_evt_drop_cand_c.valid, i_evt_drop_cand_c.carrier, CARRIER_W'(c)));

        // Clear the base of the written counter
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          base[k] = (i_clear && i_clear_carrier == CARRIER_W'(c) && i_clear_index == INDEX_W'(k)) ?
              '0 : count_r[c][k];
        end

        // Add the amount or one
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          if (INDEX_W'(k) == CNT_DROPPED_HYPS) begin
            count_r[c][k] <= base[k] + COUNT_W'(hyp_amount);
          end else if (INDEX_W'(k) == CNT_DROPPED_CANDS) begin
            count_r[c][k] <= base[k] + COUNT_W'(cand_amount);
          end else begin
            count_r[c][k] <= increment(base[k], hit[k]);
          end
        end
      end
    end
  end

  assign o_count = count_r;

  // Single events count one whatever their amount field holds
  logic unused_amounts;
  assign unused_amounts = ^{
    i_evt_pti.amount,
    i_evt_mdp.amount,
    i_evt_reject.amount,
    i_evt_drop_hyp_v.amount,
    i_evt_drop_cand_c.amount,
    i_evt_discard.amount,
    i_evt_overflow.amount
  };

`ifndef SYNTHESIS
  // Check the clear names a counter and that single events count one
  a_clear_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear |-> 32'(i_clear_index) < NUM_COUNTERS);
  a_single_amount :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_evt_pti.valid || i_evt_pti.amount == 8'd1) &&
      (!i_evt_mdp.valid || i_evt_mdp.amount == 8'd1) &&
      (!i_evt_reject.valid || i_evt_reject.amount == 8'd1) &&
      (!i_evt_drop_hyp_v.valid || i_evt_drop_hyp_v.amount == 8'd1) &&
      (!i_evt_drop_cand_c.valid || i_evt_drop_cand_c.amount == 8'd1) &&
      (!i_evt_discard.valid || i_evt_discard.amount == 8'd1) &&
      (!i_evt_overflow.valid || i_evt_overflow.amount == 8'd1));
`endif

endmodule
