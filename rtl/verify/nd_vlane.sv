// Verification correlator lane

module nd_vlane
  import nd_pkg::*;
  import nd_vlane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Block command
    input  vcmd_t i_cmd,
    output logic  o_done,
    output logic  o_done_release,
    output logic  o_late_drop,

    // Run RAM port
    output logic                 o_ram_req,
    output logic                 o_ram_we,
    output logic     [CTX_W-1:0] o_ram_addr,
    output ctx_run_t             o_ram_wdata,
    input  logic                 i_ram_gnt,
    input  logic                 i_ram_rvalid,
    input  ctx_run_t             i_ram_rdata,

    // Ring word fetch
    output vfetch_t                  o_fetch,
    output logic    [           3:0] o_fetch_offset,
    output logic    [CHIP_POS_W-1:0] o_fetch_limit,
    input  logic                     i_fetch_gnt,
    input  logic                     i_fetch_late,
    input  vfill_t                   i_fill,

    // Segment end
    output logic  o_seg_valid,
    output vseg_t o_seg,
    input  logic  i_seg_ready,

    // Activity
    output logic             o_active,
    output logic [CTX_W-1:0] o_ctx,
    output logic             o_branch
);

  localparam int unsigned RUN_CYCLES = NUM_OFFSETS * BLOCK_CHIPS;
  localparam int unsigned RUN_W = 6;
  localparam int unsigned SAMPLE_W = 8;
  localparam int unsigned BUF_SAMPLES = 2 * BUF_CHIPS;
  localparam int unsigned PROD_PART_W = VALUE_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_LOAD_WAIT,
    ST_CODE,
    ST_FILL_WAIT,
    ST_RUN,
    ST_FINISH
  } state_e;

  // Code chips of one block
  typedef struct packed {
    logic [BLOCK_CHIPS-1:0]      walsh_gold;
    logic [BLOCK_CHIPS-1:0][1:0] quadrant;
    code_state_t                 next;
  } block_code_t;

  state_e state_r;
  state_e state_nxt;

  // Command fields
  logic [CTX_W-1:0] ctx_r;
  logic branch_r;
  logic paired_r;
  logic drop_r;
  logic phase_r;
  logic [3:0] offset_r;
  logic [CHIP_POS_W-1:0] limit_r;
  logic [CARRIER_W-1:0] carrier_r;
  logic [REGION_W-1:0] word0_r;
  logic [REGION_W-1:0] word1_r;
  logic [REGION_W-1:0] word2_r;
  logic [REGION_W-1:0] word0_nxt;
  logic [REGION_W-1:0] word1_nxt;
  logic [REGION_W-1:0] word2_nxt;
  logic third_nxt;

  // Fetch and fill progress
  logic [FETCH_WORDS-1:0] asked_r;
  logic [FETCH_WORDS-1:0] filled_r;
  logic late_r;
  logic [BUF_CHIPS-1:0][CHIP_BITS-1:0] buf_r;
  logic [BUF_SAMPLES-1:0][SAMPLE_W-1:0] samples;

  // Context row and the branch of the block
  ctx_run_t run_r;
  branch_run_t own;
  branch_run_t own_next;
  logic [BLOCK_W-1:0] seg_mask;
  logic [BLOCK_W-1:0] last_block;
  logic seg_start;
  logic seg_end;
  logic seg_first;
  logic word_end;
  block_code_t code_nxt;
  block_code_t code_r;
  // The plain Gold chips are not needed by the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_CHIPS-1:0] gold;
  /* verilator lint_on UNUSEDSIGNAL */
  segsum_t [NUM_CORR-1:0] sum_r;

  // Correlation pipeline
  logic [RUN_W-1:0] run_count_r;
  logic [1:0] run_offset;
  logic [3:0] run_chip;
  logic [RUN_W-1:0] sample_index;
  logic [SAMPLE_W-1:0] sample_first;
  logic [SAMPLE_W-1:0] sample_second;
  logic [LEVEL_W-1:0] flip;
  logic signed [PROD_PART_W-1:0] word_re;
  logic signed [PROD_PART_W-1:0] word_im;
  logic prod_valid_r;
  logic [1:0] prod_offset_r;
  logic signed [PROD_PART_W-1:0] prod_word_re_r;
  logic signed [PROD_PART_W-1:0] prod_word_im_r;
  logic signed [PROD_PART_W-1:0] prod_cuw_re_r;
  logic signed [PROD_PART_W-1:0] prod_cuw_im_r;

  // Finish handshakes
  logic seg_sent_r;
  logic stored_r;
  logic seg_need;
  logic drained;

  // Segment and word position of the block
  assign own = run_r.branch[branch_r];

  always_comb begin
    seg_mask = seg_block_mask(run_r.m);
    case (run_r.nw)
      NW_1024: last_block = BLOCK_W'(63);
      NW_2048: last_block = BLOCK_W'(127);
      default: last_block = BLOCK_W'(255);
    endcase
    seg_start = (own.block & seg_mask) == '0;
    seg_end   = (own.block & seg_mask) == seg_mask;
    seg_first = (own.block & ~seg_mask) == '0;
    word_end  = own.block == last_block;
  end

  // Ring words of the block
  always_comb begin
    word0_nxt = REGION_W'(i_cmd.ring >> 4);
    word1_nxt = word0_nxt + 1'b1;
    if (word1_nxt == ring_words(i_cmd.nw)) begin
      word1_nxt = '0;
    end
    word2_nxt = word1_nxt + 1'b1;
    if (word2_nxt == ring_words(i_cmd.nw)) begin
      word2_nxt = '0;
    end
  end

  // The late pair of an even hypothesis reaches into a third word from the last chip of a word
  assign third_nxt = i_cmd.ring[3:0] == 4'd15 && i_cmd.phase;

  // Sequence the block
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_cmd.valid) begin
          state_nxt = ST_LOAD;
        end
      end
      ST_LOAD: begin
        if (i_ram_gnt) begin
          state_nxt = ST_LOAD_WAIT;
        end
      end
      ST_LOAD_WAIT: begin
        if (i_ram_rvalid) begin
          state_nxt = ST_CODE;
        end
      end
      ST_CODE: begin
        state_nxt = ST_FILL_WAIT;
      end
      ST_FILL_WAIT: begin
        if (drop_r) begin
          state_nxt = ST_FINISH;
        end else if (filled_r == '1) begin
          state_nxt = late_r ? ST_FINISH : ST_RUN;
        end
      end
      ST_RUN: begin
        if (run_count_r == RUN_W'(RUN_CYCLES - 1)) begin
          state_nxt = ST_FINISH;
        end
      end
      ST_FINISH: begin
        if ((seg_sent_r || !seg_need || (o_seg_valid && i_seg_ready))
            && (stored_r || (o_ram_req && i_ram_gnt))) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Latch the command
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_cmd.valid) begin
      ctx_r <= i_cmd.ctx;
      branch_r <= i_cmd.branch;
      paired_r <= i_cmd.paired;
      phase_r <= i_cmd.phase;
      offset_r <= i_cmd.ring[3:0];
      limit_r <= i_cmd.limit;
      carrier_r <= i_cmd.carrier;
      word0_r <= word0_nxt;
      word1_r <= word1_nxt;
      word2_r <= word2_nxt;
    end
  end

  // Track fetch grants, fills and late overwrites
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_r  <= '1;
      filled_r <= '1;
      late_r   <= 1'b0;
      drop_r   <= 1'b0;
    end else if (state_r == ST_IDLE && i_cmd.valid) begin
      asked_r  <= i_cmd.drop ? '1 : {!third_nxt, 2'b00};
      filled_r <= i_cmd.drop ? '1 : {!third_nxt, 2'b00};
      late_r   <= 1'b0;
      drop_r   <= i_cmd.drop;
    end else begin
      if (i_fetch_gnt) begin
        asked_r <= asked_r | {asked_r[FETCH_WORDS-2:0], 1'b1};
        late_r  <= late_r | i_fetch_late;
      end
      if (i_fill.valid && i_fill.lane == VLANE_W'(LANE)) begin
        filled_r[i_fill.index] <= 1'b1;
      end
    end
  end

  assign o_fetch.valid = asked_r != '1;
  assign o_fetch.carrier = carrier_r;
  assign o_fetch.word = !asked_r[0] ? word0_r : !asked_r[1] ? word1_r : word2_r;
  assign o_fetch.index = !asked_r[0] ? 2'd0 : !asked_r[1] ? 2'd1 : 2'd2;
  assign o_fetch_offset = offset_r;
  assign o_fetch_limit = limit_r;

  // Place returned chips in the sample buffer
  always_ff @(posedge i_clk) begin
    if (i_fill.valid && i_fill.lane == VLANE_W'(LANE)) begin
      for (int k = 0; k < BUF_CHIPS; k++) begin
        if (((6'(offset_r) + 6'(k)) >> 4) == 6'(i_fill.index)) begin
          buf_r[k] <= i_fill.data[(k%BLOCK_CHIPS)*CHIP_BITS+:CHIP_BITS];
        end
      end
    end
  end

  // Load the context row, which carries the table's code state when the block starts a segment
  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD_WAIT && i_ram_rvalid) begin
      run_r <= i_ram_rdata;
    end
  end

  // Generate the block's code chips
  nd_code_block u_code (
      .i_state     (own.code),
      .i_sig       (run_r.sig),
      .i_phase0    (4'd0),
      .o_gold      (gold),
      .o_walsh_gold(code_nxt.walsh_gold),
      .o_cover     (code_nxt.quadrant),
      .o_next      (code_nxt.next)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == ST_CODE) begin
      code_r <= code_nxt;
    end
  end

  // Select the two samples of one chip at one offset
  assign run_offset = run_count_r[5:4];
  assign run_chip = run_count_r[3:0];
  assign sample_index = RUN_W'({run_chip, 1'b0}) + RUN_W'(phase_r) + RUN_W'(run_offset);
  assign samples = buf_r;
  assign sample_first = samples[sample_index];
  assign sample_second = samples[sample_index+1'b1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_count_r <= '0;
    end else if (state_r == ST_RUN) begin
      run_count_r <= run_count_r + 1'b1;
    end else begin
      run_count_r <= '0;
    end
  end

  // Form the despread pair value. With levels u1 and u2 the pair value is u1 + u2 + 1, and its
  // negative is ~u1 + ~u2 + 1, so the code chip only inverts the levels before the one add.
  assign flip = {LEVEL_W{code_r.walsh_gold[run_chip]}};

  always_comb begin
    word_re = PROD_PART_W'(signed'(sample_first[3:0] ^ flip))
        + PROD_PART_W'(signed'(sample_second[3:0] ^ flip)) + PROD_PART_W'(1);
    word_im = PROD_PART_W'(signed'(sample_first[7:4] ^ flip))
        + PROD_PART_W'(signed'(sample_second[7:4] ^ flip)) + PROD_PART_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= state_r == ST_RUN;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_offset_r  <= run_offset;
    prod_word_re_r <= word_re;
    prod_word_im_r <= word_im;
    case (code_r.quadrant[run_chip])
      2'd0: begin
        prod_cuw_re_r <= word_re;
        prod_cuw_im_r <= word_im;
      end
      2'd1: begin
        prod_cuw_re_r <= word_im;
        prod_cuw_im_r <= -word_re;
      end
      2'd2: begin
        prod_cuw_re_r <= -word_re;
        prod_cuw_im_r <= -word_im;
      end
      default: begin
        prod_cuw_re_r <= -word_im;
        prod_cuw_im_r <= word_re;
      end
    endcase
  end

  // Accumulate both codes of one offset
  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD_WAIT && i_ram_rvalid) begin
      sum_r <= i_ram_rdata.branch[branch_r].coherent;
    end else if (state_r == ST_CODE && seg_start) begin
      sum_r <= '0;
    end else if (prod_valid_r) begin
      sum_r[prod_offset_r].re   <= sum_r[prod_offset_r].re + SEGSUM_W'(prod_word_re_r);
      sum_r[prod_offset_r].im   <= sum_r[prod_offset_r].im + SEGSUM_W'(prod_word_im_r);
      sum_r[3+prod_offset_r].re <= sum_r[3+prod_offset_r].re + SEGSUM_W'(prod_cuw_re_r);
      sum_r[3+prod_offset_r].im <= sum_r[3+prod_offset_r].im + SEGSUM_W'(prod_cuw_im_r);
    end
  end

  // Hand the segment to the DPDI unit and store the row
  assign seg_need = seg_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_sent_r <= 1'b0;
      stored_r   <= 1'b0;
    end else if (state_r != ST_FINISH) begin
      seg_sent_r <= 1'b0;
      stored_r   <= 1'b0;
    end else begin
      if (o_seg_valid && i_seg_ready) begin
        seg_sent_r <= 1'b1;
      end
      if (o_ram_req && o_ram_we && i_ram_gnt) begin
        stored_r <= 1'b1;
      end
    end
  end

  assign drained = !prod_valid_r;
  assign o_seg_valid = state_r == ST_FINISH && seg_need && !seg_sent_r && drained;
  assign o_seg.ctx = ctx_r;
  assign o_seg.word = own.word;
  assign o_seg.branch = branch_r;
  assign o_seg.first = seg_first;
  assign o_seg.last = word_end && (branch_r || !paired_r);
  assign o_seg.z = sum_r;

  // Advance the block's branch and keep the other branch as read
  always_comb begin
    own_next = own;
    own_next.code = code_r.next;
    own_next.coherent = sum_r;
    if (word_end) begin
      own_next.block = '0;
      own_next.word  = own.word + 1'b1;
    end else begin
      own_next.block = own.block + 1'b1;
    end
    o_ram_wdata = run_r;
    o_ram_wdata.branch[branch_r] = own_next;
  end

  assign o_ram_req  = state_r == ST_LOAD || (state_r == ST_FINISH && !stored_r && drained);
  assign o_ram_we   = state_r == ST_FINISH;
  assign o_ram_addr = ctx_r;

  // Report the end of the block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_done_release <= 1'b0;
      o_late_drop <= 1'b0;
    end else begin
      o_done <= state_r == ST_FINISH && state_nxt == ST_IDLE;
      o_done_release <= state_r == ST_FINISH && state_nxt == ST_IDLE && !seg_need;
      o_late_drop <= state_r == ST_FILL_WAIT && !drop_r && filled_r == '1 && late_r;
    end
  end

  assign o_active = state_r != ST_IDLE;
  assign o_ctx = ctx_r;
  assign o_branch = branch_r;

`ifndef SYNTHESIS
  // Commands only reach an idle lane
  a_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.valid |-> state_r == ST_IDLE);

  // Fills only answer requests
  a_fill_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fill.valid && i_fill.lane == VLANE_W'(LANE)) |-> asked_r[i_fill.index]);
`endif

endmodule
