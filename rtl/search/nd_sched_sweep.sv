// Search job timing and pins

module nd_sched_sweep
  import nd_pkg::*;
  import nd_search_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS),
    localparam int unsigned ENTRY_W      = SCHED_ENTRY_W - CARRIER_W + CARRIER_BITS,
    localparam int unsigned ENTRIES      = 2 ** ENTRY_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Carrier state, with the job table's registered copies
    input carrier_cfg_t                  i_cfg         [NUM_CARRIERS],
    input wr_pos_t                       i_wr_pos      [NUM_CARRIERS],
    input logic                          i_restart     [NUM_CARRIERS],
    input logic                          i_restart_prev[    CARRIERS],
    input seg_e                          i_m           [    CARRIERS],
    input nw_e                           i_nw          [    CARRIERS],
    input logic                          i_pair        [    CARRIERS],
    input logic         [CAPACITY_W-1:0] i_cpc         [    CARRIERS],
    input logic         [   CYCLE_W-1:0] i_now,
    input logic         [   CYCLE_W-1:0] i_pair_lead   [    CARRIERS],

    // Job table fields
    input logic                  i_job_valid   [ENTRIES],
    input logic                  i_job_epoch   [ENTRIES],
    input logic                  i_job_pair    [ENTRIES],
    input logic [CHIP_POS_W-1:0] i_job_start   [ENTRIES],
    input logic [    PASS_W-1:0] i_job_done    [ENTRIES],
    input logic [   CYCLE_W-1:0] i_job_deadline[ENTRIES],

    // Slot start placed in the ring
    input  slot_evt_t                   i_slot_evt,
    output logic                        o_event_valid,
    output logic      [  CARRIER_W-1:0] o_event_carrier,
    output logic      [ SLOT_NUM_W-1:0] o_event_slot,
    output logic      [ CHIP_POS_W-1:0] o_event_start,
    output logic      [RING_CHIP_W-1:0] o_event_ring,

    // Sweep result of one job a cycle
    output logic [ENTRY_W-1:0] o_sweep_index,
    output logic               o_sweep_epoch,
    output logic               o_sweep_ready,
    output logic               o_sweep_expire,
    output logic               o_sweep_late,
    output logic [CYCLE_W-1:0] o_sweep_deadline,

    // Entry of the next cycle's sweep result, and whether that result can drop it
    output logic [ENTRY_W-1:0] o_next_index,
    output logic               o_next_drop,

    output pin_t o_search_pin[NUM_CARRIERS]
);

  // Slot event pipeline
  logic                   event_valid_r;
  logic [  CARRIER_W-1:0] event_carrier_r;
  logic [ SLOT_NUM_W-1:0] event_slot_r;
  logic [ CHIP_POS_W-1:0] event_start_r;
  logic [ CHIP_POS_W-1:0] event_wr_r;
  logic [RING_CHIP_W-1:0] event_ring_r;
  logic [RING_CHIP_W-1:0] event_age_r;
  logic [RING_CHIP_W-1:0] event2_ring_r;
  logic [RING_CHIP_W-1:0] event_ring_len;
  logic                   event2_valid_r;
  logic [  CARRIER_W-1:0] event2_carrier_r;
  logic [ SLOT_NUM_W-1:0] event2_slot_r;
  logic [ CHIP_POS_W-1:0] event2_start_r;

  // Sweep pipeline
  logic [    ENTRY_W-1:0] sweep_r;
  logic [    ENTRY_W-1:0] s1_index_r;
  logic                   s1_valid_r;
  logic                   s1_epoch_r;
  logic [ CHIP_POS_W-1:0] s1_start_r;
  logic [ CHIP_POS_W-1:0] s1_wr_r;
  logic [ CHIP_POS_W-1:0] s1_wr_second_r;
  logic                   s1_pair_r;
  logic [    CYCLE_W-1:0] s1_deadline_r;
  logic [    CYCLE_W-1:0] s1_lead_r;
  logic [ CAPACITY_W-1:0] s1_cpc_r;
  nw_e                    s1_nw_r;
  logic [    ENTRY_W-1:0] s2_index_r;
  logic                   s2_valid_r;
  logic                   s2_epoch_r;
  logic [ CHIP_POS_W-1:0] s2_age_r;
  logic [ CHIP_POS_W-1:0] s2_age_second_r;
  logic                   s2_pair_r;
  logic [    CYCLE_W-1:0] s2_late_at_r;
  logic [    CYCLE_W-1:0] s2_period_r;
  nw_e                    s2_nw_r;
  logic [    ENTRY_W-1:0] s3_index_r;
  logic                   s3_epoch_r;
  logic                   s3_ready_r;
  logic                   s3_expire_r;
  logic                   s3_late_r;
  logic [    CYCLE_W-1:0] s3_deadline_r;

  // Capture a slot start and place it in the ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_slot_evt.valid &&
          ((CARRIER_W + 1)'(i_slot_evt.carrier) < (CARRIER_W + 1)'(CARRIERS)) &&
          i_cfg[i_slot_evt.carrier].enable && i_wr_pos[i_slot_evt.carrier].active &&
          !is_secondary(i_slot_evt.carrier, i_cfg[i_slot_evt.carrier]) &&
          !i_restart[i_slot_evt.carrier] && !i_restart_prev[i_slot_evt.carrier[CARRIER_BITS-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    event_carrier_r <= i_slot_evt.carrier;
    event_slot_r <= i_slot_evt.slot_num;
    event_start_r <= i_slot_evt.start_chip;
    event_ring_r <= i_wr_pos[i_slot_evt.carrier].ring;
    event_wr_r <= i_wr_pos[i_slot_evt.carrier].chip;
  end

  // Measure how far the write position has passed the slot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event2_valid_r <= 1'b0;
    end else begin
      event2_valid_r <= event_valid_r && !i_restart_prev[event_carrier_r[CARRIER_BITS-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    event2_carrier_r <= event_carrier_r;
    event2_slot_r <= event_slot_r;
    event2_start_r <= event_start_r;
    event_age_r <= RING_CHIP_W'(event_wr_r - event_start_r);
    event2_ring_r <= event_ring_r;
  end

  logic [RING_CHIP_W-1:0] event_ring_start;

  assign event_ring_len = ring_chips(i_nw[event2_carrier_r[CARRIER_BITS-1:0]]);
  assign event_ring_start = (event2_ring_r >= event_age_r) ? event2_ring_r - event_age_r :
      event2_ring_r + event_ring_len - event_age_r;

  assign o_event_valid = event2_valid_r;
  assign o_event_carrier = event2_carrier_r;
  assign o_event_slot = event2_slot_r;
  assign o_event_start = event2_start_r;
  assign o_event_ring = event_ring_start;

  // Sweep every job once in 64 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
    end else begin
      sweep_r <= sweep_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [CARRIER_BITS-1:0] carrier;
    carrier = sweep_r[ENTRY_W-1:2];
    s1_index_r <= sweep_r;
    s1_valid_r <= i_job_valid[sweep_r];
    s1_epoch_r <= i_job_epoch[sweep_r];
    s1_start_r <= i_job_start[sweep_r];
    s1_wr_r <= i_wr_pos[CARRIER_W'(carrier)].chip;
    s1_wr_second_r <= i_wr_pos[CARRIER_W'(carrier)|CARRIER_W'(1)].chip;
    s1_pair_r <= i_job_pair[sweep_r];
    s1_deadline_r <= i_job_deadline[sweep_r];
    s1_lead_r <= i_pair_lead[carrier];
    s1_cpc_r <= i_cpc[carrier];
    s1_nw_r <= i_nw[carrier];
  end

  always_ff @(posedge i_clk) begin
    s2_index_r <= s1_index_r;
    s2_valid_r <= s1_valid_r;
    s2_epoch_r <= s1_epoch_r;
    s2_age_r <= s1_wr_r - s1_start_r;
    s2_age_second_r <= s1_wr_second_r - s1_start_r;
    s2_pair_r <= s1_pair_r;
    s2_late_at_r <= s1_deadline_r - s1_lead_r;
    s2_period_r <= CYCLE_W'(s1_cpc_r) << nw_log2(s1_nw_r);
    s2_nw_r <= s1_nw_r;
  end

  // Compare a chip difference with a positive age as a signed number. A ring whose beats have
  // stopped falls behind the job's first chip, and its difference must not wrap to a large age.
  function automatic logic chips_reached(logic [CHIP_POS_W-1:0] age, logic [CHIP_POS_W-1:0] need);
    return !age[CHIP_POS_W-1] && (age >= need);
  endfunction

  // Mark a job ready once chip S_k + N_W + 95 is written, and expire it at S_k + 2 N_W + 81.
  // The ring is written in whole 16-chip words, so the word holding S_k can reopen 15 chips early.
  // A pair's job waits for both rings and expires on the primary's, which leads.
  logic [CHIP_POS_W-1:0] ready_age;
  logic [CHIP_POS_W-1:0] expire_age;
  logic                  expire_nxt;
  logic                  late_nxt;

  always_comb begin
    ready_age  = CHIP_POS_W'(16'(nw_chips(s2_nw_r)) + 16'(WINDOW_CHIPS));
    expire_age = CHIP_POS_W'(16'({nw_chips(s2_nw_r), 1'b0}) + 16'(WINDOW_CHIPS - 15));
    expire_nxt = s2_valid_r && chips_reached(s2_age_r, expire_age);
    late_nxt   = s2_valid_r && s2_pair_r && ($signed(i_now - s2_late_at_r) >= 0);
  end

  always_ff @(posedge i_clk) begin
    logic primary_ready;
    logic second_ready;
    primary_ready = chips_reached(s2_age_r, ready_age);
    second_ready  = chips_reached(s2_age_second_r, ready_age);
    s3_index_r <= s2_index_r;
    s3_epoch_r <= s2_epoch_r;
    s3_ready_r <= s2_valid_r && primary_ready && (!s2_pair_r || second_ready);
    s3_expire_r <= expire_nxt;
    s3_late_r <= late_nxt;
    s3_deadline_r <= i_now + s2_period_r;
  end

  assign o_sweep_index = s3_index_r;
  assign o_sweep_epoch = s3_epoch_r;
  assign o_sweep_ready = s3_ready_r;
  assign o_sweep_expire = s3_expire_r;
  assign o_sweep_late = s3_late_r;
  assign o_sweep_deadline = s3_deadline_r;
  assign o_next_index = s2_index_r;
  assign o_next_drop = expire_nxt || late_nxt;

  // Pin the first chip of the oldest pass still reading
  logic                  pin_valid_r[ENTRIES];
  logic [CHIP_POS_W-1:0] pin_chip_r [ENTRIES];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [PASS_W-1:0] done;
      done = i_job_done[i];
      pin_valid_r[i] <= i_job_valid[i];
      pin_chip_r[i] <= i_job_start[i] + ((i_m[i>>2] == SEG_128) ?
          CHIP_POS_W'({done, 4'd0}) : CHIP_POS_W'({done, 4'd0}) + CHIP_POS_W'({done, 3'd0}));
    end
  end

  pin_t pin_nxt[CARRIERS];

  for (genvar c = 0; c < CARRIERS; c++) begin : g_pin
    logic                    valid  [CARRIER_JOBS];
    logic [  CHIP_POS_W-1:0] chip   [CARRIER_JOBS];
    logic [CARRIER_JOBS-1:0] earlier[CARRIER_JOBS];

    // Compare every pair in one level, then select
    always_comb begin
      for (int e = 0; e < CARRIER_JOBS; e++) begin
        valid[e] = pin_valid_r[4*c+e];
        chip[e]  = pin_chip_r[4*c+e];
      end
      for (int a = 0; a < CARRIER_JOBS; a++) begin
        for (int b = 0; b < CARRIER_JOBS; b++) begin
          earlier[a][b] = !valid[b] || (a == b) ||
              ((a < b) ? ($signed(chip[a] - chip[b]) <= 0) : ($signed(chip[a] - chip[b]) < 0));
        end
      end
    end

    always_comb begin
      pin_nxt[c].valid = valid[0] || valid[1] || valid[2];
      pin_nxt[c].chip  = '0;
      for (int e = 0; e < CARRIER_JOBS; e++) begin
        if (valid[e] && (&earlier[e])) begin
          pin_nxt[c].chip = chip[e];
        end
      end
    end

    // Pin a paired secondary's ring where the pair's jobs pin the primary's, because a pass pair
    // reads the same chips of both rings
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_search_pin[c] <= '0;
      end else if ((c % 2 == 1) && i_pair[c-c%2]) begin
        o_search_pin[c] <= pin_nxt[c-c%2];
      end else begin
        o_search_pin[c] <= pin_nxt[c];
      end
    end
  end

  // Leave the pins of carriers past the table invalid
  for (genvar c = CARRIERS; c < NUM_CARRIERS; c++) begin : g_pin_unused
    always_ff @(posedge i_clk) begin
      o_search_pin[c] <= '0;
    end
  end

`ifndef SYNTHESIS
  // Place the slot start inside the ring
  a_event_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event2_valid_r |-> event_ring_start < event_ring_len);
`endif

endmodule
