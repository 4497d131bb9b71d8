// Sixteen-chip code generator

module nd_code_block
  import nd_pkg::*;
(
    input  code_state_t                           i_state,
    input  logic        [         SIG_W-1:0]      i_sig,
    input  logic        [               3:0]      i_phase0,
    output logic        [CHIPS_PER_WORD-1:0]      o_gold,
    output logic        [CHIPS_PER_WORD-1:0]      o_walsh_gold,
    output logic        [CHIPS_PER_WORD-1:0][1:0] o_cover,
    output code_state_t                           o_next
);

  code_state_t state[CHIPS_PER_WORD+1];

  // Step the three registers once a chip
  always_comb begin
    state[0] = i_state;
    for (int chip = 0; chip < CHIPS_PER_WORD; chip++) begin
      state[chip+1] = code_step(state[chip]);
    end
  end

  // Read the chips of the block
  always_comb begin
    for (int chip = 0; chip < CHIPS_PER_WORD; chip++) begin
      o_gold[chip] = gold_bit(state[chip]);
      o_walsh_gold[chip] = gold_bit(state[chip]) ^ walsh_bit(i_sig, i_phase0 + 4'(chip));
      o_cover[chip] = cover_index(state[chip]);
    end
  end

  assign o_next = state[CHIPS_PER_WORD];

endmodule
