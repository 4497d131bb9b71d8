// Search admission check

module nd_admission
  import nd_pkg::*;
  import nd_regs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_enable  [NUM_CARRIERS],
    input  rate_e                  i_rate    [NUM_CARRIERS],
    input  nw_e                    i_nw      [NUM_CARRIERS],
    input  seg_e                   i_m       [NUM_CARRIERS],
    input  logic                   i_pair    [NUM_CARRIERS],
    input  logic  [CAPACITY_W-1:0] i_capacity,
    output logic                   o_busy,
    output logic                   o_done,
    output logic                   o_admitted
);

  localparam int unsigned NUM_CLASSES = 5;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned PASS_W = 16;
  localparam int unsigned ACC_W = ADMIT_ACC_W;
  localparam int unsigned SHIFT_W = 4;
  localparam logic [CARRIER_W-1:0] LAST_CARRIER = CARRIER_W'(NUM_CARRIERS - 1);
  localparam logic [CLASS_W-1:0] LAST_CLASS = CLASS_W'(NUM_CLASSES - 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_SCAN_DRAIN,
    ST_CLASS,
    ST_CLASS_DRAIN,
    ST_SUM,
    ST_COMPARE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [CARRIER_W-1:0] carrier_r;
  logic [CARRIER_W-1:0] carrier_nxt;
  logic [CLASS_W-1:0] class_r;
  logic [CLASS_W-1:0] class_nxt;
  logic done_r;
  logic admitted_r;

  // Datapath registers
  logic mix_r;
  logic [NUM_CLASSES-1:0] present_r;
  logic [ACC_W-1:0] limit_r;
  logic scan_valid_r;
  logic scan_enable_r;
  logic [CLASS_W-1:0] scan_class_r;
  logic [PASS_W-1:0] scan_pass_r;
  logic [PASS_W-1:0] scan_job_r;
  logic [ACC_W-1:0] load_r;
  logic [PASS_W-1:0] class_job_r[NUM_CLASSES];
  logic [PASS_W-1:0] class_pass_r[NUM_CLASSES];
  logic [PASS_W-1:0] suffix_job_r;
  logic [PASS_W-1:0] suffix_pass_r;
  logic block_valid_r;
  logic [PASS_W:0] block_sum_r;
  logic [SHIFT_W-1:0] block_shift_r;
  logic [ACC_W-1:0] block_r;
  logic [ACC_W-1:0] total_r;

  // Word period class, larger means a longer word period
  function automatic logic [CLASS_W-1:0] class_of(nw_e nw, rate_e rate);
    return CLASS_W'(3'd2 + {1'b0, nw} - {1'b0, rate});
  endfunction

  // Load shift s = rate + 16 - log2(N_W), which is 8 - class
  function automatic logic [SHIFT_W-1:0] shift_of(logic [CLASS_W-1:0] word_class);
    return SHIFT_W'(4'd8 - {1'b0, word_class});
  endfunction

  // Sequence the scan over carriers and then over classes
  always_comb begin
    state_nxt   = state_r;
    carrier_nxt = carrier_r;
    class_nxt   = class_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt   = ST_SCAN;
          carrier_nxt = '0;
        end
      end
      ST_SCAN: begin
        carrier_nxt = carrier_r + 1'b1;
        if (carrier_r == LAST_CARRIER) begin
          state_nxt = ST_SCAN_DRAIN;
        end
      end
      ST_SCAN_DRAIN: begin
        state_nxt = ST_CLASS;
        class_nxt = LAST_CLASS;
      end
      ST_CLASS: begin
        class_nxt = class_r - 1'b1;
        if (class_r == '0) begin
          state_nxt = ST_CLASS_DRAIN;
        end
      end
      ST_CLASS_DRAIN: state_nxt = ST_SUM;
      ST_SUM: state_nxt = ST_COMPARE;
      ST_COMPARE: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      carrier_r  <= '0;
      class_r    <= '0;
      done_r     <= 1'b0;
      admitted_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      carrier_r <= carrier_nxt;
      class_r   <= class_nxt;
      done_r    <= (state_r == ST_COMPARE);
      if (state_r == ST_COMPARE) begin
        admitted_r <= (total_r <= limit_r);
      end
    end
  end

  // Find the M mix, the classes present and the capacity limit
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      logic has_128;
      logic has_other;
      logic [NUM_CLASSES-1:0] present;
      has_128   = 1'b0;
      has_other = 1'b0;
      present   = '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (i_enable[c]) begin
          has_128 = has_128 | (i_m[c] == SEG_128);
          has_other = has_other | (i_m[c] != SEG_128);
          present[class_of(i_nw[c], i_rate[c])] = 1'b1;
        end
      end
      mix_r     <= has_128 && has_other;
      present_r <= present;
    end
  end

  // Multiply CAPACITY by the ceiling one bit a scan step, most significant bit first
  // The scan has exactly one step for each of the 16 bits of the ceiling, and CAPACITY cannot
  // change while the COMMIT write waits, so the product is ready well before the compare.
  localparam logic [15:0] CEILING = 16'(ADMIT_CEILING);
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      limit_r <= '0;
    end else if (state_r == ST_SCAN) begin
      limit_r <= (limit_r << 1) + (CEILING[4'(LAST_CARRIER-carrier_r)] ? ACC_W'(i_capacity) : '0);
    end
  end

  // Form P * Q and Q of one carrier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_valid_r <= 1'b0;
    end else begin
      scan_valid_r <= (state_r == ST_SCAN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCAN) begin
      logic [PASS_W-1:0] pass;
      pass = PASS_W'(nw_chips(i_nw[carrier_r])) + PASS_W'(ADMIT_PASS_EXTRA) +
          (mix_r ? PASS_W'(ADMIT_GAP) : '0);

      // Charge a pair as a pass pair, both branches of its primary's configuration
      if (i_pair[carrier_r]) begin
        pass = pass << 1;
      end
      scan_enable_r <= i_enable[carrier_r];
      scan_class_r <= class_of(i_nw[carrier_r], i_rate[carrier_r]);
      scan_pass_r <= pass;
      scan_job_r <= (pass << 2) + ((i_m[carrier_r] == SEG_128) ? (pass << 1) : '0);
    end
  end

  // Accumulate the load and the longest job and pass of each class
  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      load_r <= '0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        class_job_r[k]  <= '0;
        class_pass_r[k] <= '0;
      end
    end else if (scan_valid_r && scan_enable_r) begin
      load_r <= load_r + (ACC_W'(scan_job_r) << shift_of(scan_class_r));
      if (scan_job_r > class_job_r[scan_class_r]) begin
        class_job_r[scan_class_r] <= scan_job_r;
      end
      if (scan_pass_r > class_pass_r[scan_class_r]) begin
        class_pass_r[scan_class_r] <= scan_pass_r;
      end
    end
  end

  // Walk the classes from the longest word period down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_valid_r <= 1'b0;
    end else begin
      block_valid_r <= (state_r == ST_CLASS) && present_r[class_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCAN_DRAIN) begin
      suffix_job_r  <= '0;
      suffix_pass_r <= '0;
    end else if (state_r == ST_CLASS) begin
      logic higher;
      higher = 1'b0;
      for (int k = 0; k < NUM_CLASSES; k++) begin
        if (k > int'(class_r)) begin
          higher = higher | present_r[k];
        end
      end
      block_sum_r   <= {1'b0, suffix_job_r} + {1'b0, suffix_pass_r};
      block_shift_r <= shift_of(class_r);
      if (higher && class_job_r[class_r] > suffix_job_r) begin
        suffix_job_r <= class_job_r[class_r];
      end
      if (class_pass_r[class_r] > suffix_pass_r) begin
        suffix_pass_r <= class_pass_r[class_r];
      end
    end
  end

  // Keep the worst blocking over the classes present
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SCAN_DRAIN) begin
      block_r <= '0;
    end else if (block_valid_r) begin
      logic [ACC_W-1:0] block;
      block = ACC_W'(block_sum_r) << block_shift_r;
      if (block > block_r) begin
        block_r <= block;
      end
    end
  end

  // Add the blocking to the load
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SUM) begin
      total_r <= load_r + block_r;
    end
  end

  assign o_busy = (state_r != ST_IDLE);
  assign o_done = done_r;
  assign o_admitted = admitted_r;

`ifndef SYNTHESIS
  // Check the scan has one step for each bit of the ceiling
  if (NUM_CARRIERS != $bits(CEILING)) begin : g_ceiling_steps
    $error("nd_admission: the serial product needs %0d scan steps", $bits(CEILING));
  end

  // Check the serial product before the compare
  a_limit_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_COMPARE |-> limit_r == ACC_W'(i_capacity) * ACC_W'(ADMIT_CEILING));

  // Check the result arrives well inside the commit budget
  int unsigned busy_cycles;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_busy) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  a_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_cycles < 40);
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> !i_start);
`endif

endmodule
