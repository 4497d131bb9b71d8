// Register block

module nd_regs
  import nd_pkg::*;
  import nd_regs_pkg::*;
#(
    parameter  int unsigned CARRIERS     = NUM_CARRIERS,
    localparam int unsigned CARRIER_BITS = $clog2(CARRIERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Status from the units
    input logic                     i_commit_ready  [NUM_CARRIERS],
    input logic                     i_beat          [NUM_CARRIERS],
    input pair_evt_t                i_pair_evt,
    input logic                     i_table_building,
    input dma_status_t              i_dma_status,
    input thr_t                     i_thr           [NUM_CARRIERS],
    input logic        [GAIN_W-1:0] i_gain          [NUM_CARRIERS],
    input logic                     i_active        [NUM_CARRIERS],

    // Counter events
    input evt_t i_evt_pti,
    input evt_t i_evt_mdp,
    input evt_t i_evt_reject,
    input evt_t i_evt_drop_hyp_s,
    input evt_t i_evt_drop_hyp_v,
    input evt_t i_evt_drop_cand_p,
    input evt_t i_evt_drop_cand_c,
    input evt_t i_evt_discard,
    input evt_t i_evt_overflow,

    // Configuration and control
    output carrier_cfg_t o_cfg          [NUM_CARRIERS],
    output global_cfg_t  o_glb,
    output logic         o_restart      [NUM_CARRIERS],
    output logic         o_build,
    output logic         o_axi_err_clear,
    output logic         o_irq
);

  localparam int unsigned PAIRS = CARRIERS / 2;
  localparam int unsigned PAIR_BITS = $clog2(PAIRS) > 0 ? $clog2(PAIRS) : 1;
  localparam int unsigned CFG0_W = 17;
  localparam int unsigned CFG1_W = 25;
  localparam int unsigned CFG2_W = 28;
  localparam int unsigned CFG3_W = 28;
  localparam int unsigned NUM_COUNTERS = 7;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned ERROR_W = 4;
  localparam int unsigned SEARCH_CFG_W = 19;
  localparam int unsigned RING_LO_W = 27;
  localparam int unsigned RING_HI_W = 8;
  localparam logic [5:0] CARRIER_BLOCK_FIRST = 6'd4;
  localparam logic [5:0] CARRIER_BLOCK_END = 6'(4 + NUM_CARRIERS);
  localparam logic [6:0] PAIR_ORDER_BLOCK = 7'(REG_PAIR_ORDER_BASE >> 5);
  localparam logic [15:0] RING_SIZE_MIN = 16'd2;
  localparam logic [GAIN_W-1:0] GAIN_INIT_MIN = 16'd16;
  localparam logic [R_W-1:0] R_MIN = 5'd4;
  localparam logic [R_W-1:0] R_MAX = 5'd16;

  // Carrier counters in address order from DETECTS
  typedef enum logic [2:0] {
    CNT_DETECTS,
    CNT_MDPS,
    CNT_REJECTS,
    CNT_DROPPED_HYPS,
    CNT_DROPPED_CANDS,
    CNT_DISCARDS,
    CNT_OVERFLOWS
  } counter_e;

  // Register kinds seen by the decoder
  typedef enum logic [4:0] {
    REG_NONE,
    REG_G_ID,
    REG_G_VERSION,
    REG_G_CTRL,
    REG_G_GOLD,
    REG_G_CAPACITY,
    REG_G_SEARCH,
    REG_G_FLOOR,
    REG_G_STATUS,
    REG_G_ERROR,
    REG_G_INT_STATUS,
    REG_G_INT_ENABLE,
    REG_G_RING_LO,
    REG_G_RING_HI,
    REG_G_RING_SIZE,
    REG_G_RING_WR,
    REG_G_RING_RD,
    REG_G_COAL_COUNT,
    REG_G_COAL_TIMER,
    REG_G_REPORTS,
    REG_G_REPORT_DROPS,
    REG_G_PAIR_ORDER,
    REG_CFG0,
    REG_CFG1,
    REG_CFG2,
    REG_CFG3,
    REG_COMMIT,
    REG_CSTATUS,
    REG_NOISE,
    REG_GAIN,
    REG_ACTIVE_CFG0,
    REG_COUNTER
  } reg_e;

  typedef struct packed {
    reg_e                 kind;
    logic [CARRIER_W-1:0] carrier;
    counter_e             counter;
    logic [PAIR_W-1:0]    pair;
  } decode_t;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_COMMIT,
    APB_DONE
  } apb_state_e;

  // APB state
  apb_state_e apb_state_r;
  logic pready_r;
  logic pslverr_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic [CARRIER_W-1:0] commit_carrier_r;
  logic commit_bad_fields_r;

  // Global registers
  logic ctrl_enable_r;
  logic ctrl_dma_enable_r;
  logic [LFSR_W-1:0] gold_code_r;
  logic [CAPACITY_W-1:0] capacity_r;
  logic [SEARCH_CFG_W-1:0] search_cfg_r;
  logic [STAT_W-1:0] noise_floor_r;
  logic [ERROR_W-1:0] error_r;
  logic [ERROR_W-1:0] error_nxt;
  logic drop_r;
  logic drop_nxt;
  logic [INT_W-1:0] int_enable_r;
  logic [RING_LO_W-1:0] ring_base_lo_r;
  logic [RING_HI_W-1:0] ring_base_hi_r;
  logic [15:0] ring_size_r;
  logic [15:0] ring_rd_r;
  logic [15:0] coal_count_r;
  logic [31:0] coal_timer_r;
  logic [COUNT_W-1:0] report_drops_r;

  // Carrier registers. A reduced build keeps CARRIERS of each and indexes them by the low bits
  // of the carrier number, so the carriers above its size share the registers of lower ones.
  logic [CFG0_W-1:0] shadow0_r[CARRIERS];
  logic [CFG1_W-1:0] shadow1_r[CARRIERS];
  logic [CFG2_W-1:0] shadow2_r[CARRIERS];
  logic [CFG3_W-1:0] shadow3_r[CARRIERS];
  logic [CFG0_W-1:0] active0_r[CARRIERS];
  logic [CFG1_W-1:0] active1_r[CARRIERS];
  logic [CFG2_W-1:0] active2_r[CARRIERS];
  logic [CFG3_W-1:0] active3_r[CARRIERS];
  logic pending_r[CARRIERS];
  logic [COUNT_W-1:0] counter_r[CARRIERS][NUM_COUNTERS];
  logic [COUNT_W-1:0] pair_order_r[PAIRS];

  // CTRL.ENABLE as each carrier last restarted with it. A pair takes a new CTRL.ENABLE at its
  // restart beats, so its carriers are not enabled before they restart.
  logic started_r[CARRIERS];

  // Control outputs
  logic restart_r[CARRIERS];
  logic build_r;
  logic build_after_reset_r;
  logic axi_err_clear_r;
  logic irq_r;

  // Transfer decode
  decode_t access;
  logic [CARRIER_BITS-1:0] access_index;
  logic [CARRIER_BITS-1:0] commit_index;
  logic [PAIR_BITS-1:0] access_pair;
  logic access_joined;
  logic access_first;
  logic access_done;
  logic write_fire;
  logic write_early;
  logic refuse;
  logic ring_locked;
  logic [APB_DATA_W-1:0] read_value;
  logic [CFG0_W-1:0] wdata0;
  logic [CFG1_W-1:0] wdata1;
  logic [CFG2_W-1:0] wdata2;
  logic [CFG3_W-1:0] wdata3;

  // Commit check
  logic admission_start;
  logic admission_busy;
  logic admission_done;
  logic admission_ok;
  logic candidate_enable[NUM_CARRIERS];
  logic candidate_pair[NUM_CARRIERS];
  logic commit_pair_refused;
  rate_e candidate_rate[NUM_CARRIERS];
  nw_e candidate_nw[NUM_CARRIERS];
  seg_e candidate_m[NUM_CARRIERS];

  // Write events
  logic gold_write;
  logic enable_change;
  logic enable_set;
  logic enable_clear;
  logic ctrl_enable_next;
  logic apply[CARRIERS];
  logic restart_nxt[CARRIERS];

  // Pair sequencing
  logic beat_commit[PAIRS];
  logic primary_restart[PAIRS];
  logic take_commit[PAIRS];
  logic secondary_restart[PAIRS];
  logic secondary_release[PAIRS];
  logic secondary_update[PAIRS];
  logic pair_next[PAIRS];
  logic joined[PAIRS];
  logic joined_next[PAIRS];
  logic [CFG0_W-1:0] primary_next0[PAIRS];
  logic [CFG1_W-1:0] primary_next1[PAIRS];
  logic [CFG2_W-1:0] primary_next2[PAIRS];
  logic [CFG3_W-1:0] primary_next3[PAIRS];
  logic [ERROR_W-1:0] error_set;
  logic [ERROR_W-1:0] error_clear;
  logic [INT_W-1:0] int_status;
  logic [INT_W-1:0] int_status_nxt;

  // Split an address into register kind, carrier and counter
  function automatic decode_t decode(logic [APB_ADDR_W-1:2] addr);
    decode_t result;
    logic [5:0] block;
    logic [5:0] offset;
    logic [APB_ADDR_W-1:0] word;
    word = {addr, 2'b00};
    block = word[APB_ADDR_W-1:6];
    offset = word[5:0];
    result.kind = REG_NONE;
    result.carrier = CARRIER_W'(block - CARRIER_BLOCK_FIRST);
    result.counter = CNT_DETECTS;
    result.pair = word[2+:PAIR_W];
    if (block >= CARRIER_BLOCK_FIRST && block < CARRIER_BLOCK_END) begin
      unique case (offset)
        REG_C_CFG0: result.kind = REG_CFG0;
        REG_C_CFG1: result.kind = REG_CFG1;
        REG_C_CFG2: result.kind = REG_CFG2;
        REG_C_CFG3: result.kind = REG_CFG3;
        REG_C_COMMIT: result.kind = REG_COMMIT;
        REG_C_STATUS: result.kind = REG_CSTATUS;
        REG_C_NOISE: result.kind = REG_NOISE;
        REG_C_GAIN: result.kind = REG_GAIN;
        REG_C_ACTIVE_CFG0: result.kind = REG_ACTIVE_CFG0;
        REG_C_DETECTS,
        REG_C_MDPS,
        REG_C_REJECTS,
        REG_C_DROPPED_HYPS,
        REG_C_DROPPED_CANDS,
        REG_C_DISCARDS,
        REG_C_OVERFLOWS: begin
          result.kind = REG_COUNTER;
          result.counter = counter_e'(3'(offset[5:2] - REG_C_DETECTS[5:2]));
        end
        default: result.kind = REG_NONE;
      endcase
    end else begin
      unique case (word)
        REG_ID: result.kind = REG_G_ID;
        REG_VERSION: result.kind = REG_G_VERSION;
        REG_CTRL: result.kind = REG_G_CTRL;
        REG_GOLD_CODE: result.kind = REG_G_GOLD;
        REG_CAPACITY: result.kind = REG_G_CAPACITY;
        REG_SEARCH_CFG: result.kind = REG_G_SEARCH;
        REG_NOISE_FLOOR: result.kind = REG_G_FLOOR;
        REG_STATUS: result.kind = REG_G_STATUS;
        REG_ERROR: result.kind = REG_G_ERROR;
        REG_INT_STATUS: result.kind = REG_G_INT_STATUS;
        REG_INT_ENABLE: result.kind = REG_G_INT_ENABLE;
        REG_RING_BASE_LO: result.kind = REG_G_RING_LO;
        REG_RING_BASE_HI: result.kind = REG_G_RING_HI;
        REG_RING_SIZE: result.kind = REG_G_RING_SIZE;
        REG_RING_WR: result.kind = REG_G_RING_WR;
        REG_RING_RD: result.kind = REG_G_RING_RD;
        REG_COAL_COUNT: result.kind = REG_G_COAL_COUNT;
        REG_COAL_TIMER: result.kind = REG_G_COAL_TIMER;
        REG_REPORTS: result.kind = REG_G_REPORTS;
        REG_REPORT_DROPS: result.kind = REG_G_REPORT_DROPS;
        default: result.kind = REG_NONE;
      endcase
      if (word[APB_ADDR_W-1:5] == PAIR_ORDER_BLOCK) begin
        result.kind = REG_G_PAIR_ORDER;
      end
    end
    return result;
  endfunction

  // Read-only registers refuse every write
  function automatic logic read_only(reg_e kind);
    return kind inside {REG_G_ID, REG_G_VERSION, REG_G_STATUS, REG_G_RING_WR, REG_G_REPORTS,
                        REG_CSTATUS, REG_NOISE, REG_GAIN, REG_ACTIVE_CFG0};
  endfunction

  // Check the fields of a carrier configuration
  // verilator lint_off UNUSEDSIGNAL
  // Whole register words are passed for clarity, ENABLE, N_MD and the AGC fields need no check.
  function automatic logic fields_legal(logic [CFG0_W-1:0] cfg0, logic [CFG1_W-1:0] cfg1,
                                        logic [CFG2_W-1:0] cfg2, logic [CFG3_W-1:0] cfg3);
    logic [1:0] rate;
    logic [1:0] nw;
    logic [1:0] m;
    logic [R_W-1:0] r;
    logic [OFFSET_W-1:0] offset;
    rate = cfg0[CFG0_RATE_LSB+:2];
    nw = cfg0[CFG0_NW_LSB+:2];
    m = cfg0[CFG0_M_LSB+:2];
    r = cfg0[CFG0_R_LSB+:R_W];
    offset = cfg2[CFG2_OFFSET_LSB+:OFFSET_W];
    return (rate != 2'd3) && (nw != 2'd3) && (m != 2'd3) && (r >= R_MIN) && (r <= R_MAX) &&
        (13'(offset) < nw_chips(
        nw_e'(nw)
    )) && (cfg2[CFG2_GAIN_INIT_LSB+:GAIN_W] >= GAIN_INIT_MIN) &&
        (cfg1[CFG1_XI_CPRE_LSB+:XI_W] != '0) && (cfg1[CFG1_XI_CUW_LSB+:XI_W] != '0) &&
        (cfg3[CFG3_XI_VER_LSB+:XI_W] != '0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Unpack raw configuration words
  // verilator lint_off UNUSEDSIGNAL
  // CFG3 is passed whole, the bits between its fields are always zero.
  function automatic carrier_cfg_t unpack_cfg(logic [CFG0_W-1:0] cfg0, logic [CFG1_W-1:0] cfg1,
                                              logic [CFG2_W-1:0] cfg2, logic [CFG3_W-1:0] cfg3);
    carrier_cfg_t cfg;
    cfg.enable = cfg0[CFG0_ENABLE];
    cfg.rate = rate_e'(cfg0[CFG0_RATE_LSB+:2]);
    cfg.nw = nw_e'(cfg0[CFG0_NW_LSB+:2]);
    cfg.m = seg_e'(cfg0[CFG0_M_LSB+:2]);
    cfg.r = cfg0[CFG0_R_LSB+:R_W];
    cfg.nmd = cfg0[CFG0_NMD_LSB+:NMD_W];
    cfg.xi_cpre = cfg1[CFG1_XI_CPRE_LSB+:XI_W];
    cfg.xi_cuw = cfg1[CFG1_XI_CUW_LSB+:XI_W];
    cfg.xi_ver = cfg3[CFG3_XI_VER_LSB+:XI_W];
    cfg.nearfar = cfg3[CFG3_NEARFAR_LSB+:NEARFAR_W];
    cfg.agc_target = cfg1[CFG1_AGC_TARGET_LSB+:AGC_TARGET_W];
    cfg.agc_freeze = cfg1[CFG1_AGC_FREEZE];
    cfg.agc_gain_init = cfg2[CFG2_GAIN_INIT_LSB+:GAIN_W];
    cfg.window_offset = cfg2[CFG2_OFFSET_LSB+:OFFSET_W];
    cfg.pair = cfg0[CFG0_PAIR];
    return cfg;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reset values of the carrier words
  localparam logic [CFG0_W-1:0] CFG0_RESET = CFG0_W'({NMD_RESET, R_RESET, 7'd0});
  localparam logic [CFG1_W-1:0] CFG1_RESET = {1'b0, AGC_TARGET_RESET, XI_CUW_RESET, XI_CPRE_RESET};
  localparam logic [CFG2_W-1:0] CFG2_RESET = {12'd0, GAIN_INIT_RESET};
  localparam logic [CFG3_W-1:0] CFG3_RESET =
      (CFG3_W'(NEARFAR_RESET) << CFG3_NEARFAR_LSB) | (CFG3_W'(XI_VER_RESET) << CFG3_XI_VER_LSB);

  // Keep only the CFG3 fields, so that the bits between them read as zero
  localparam logic [CFG3_W-1:0] CFG3_FIELDS =
      (CFG3_W'({NEARFAR_W{1'b1}}) << CFG3_NEARFAR_LSB) | (CFG3_W'({XI_W{1'b1}}) << CFG3_XI_VER_LSB);

  // Decode the transfer on the bus
  assign access = decode(i_apb_paddr[APB_ADDR_W-1:2]);
  assign access_index = CARRIER_BITS'(fold_carrier(int'(access.carrier), CARRIERS));
  assign commit_index = CARRIER_BITS'(fold_carrier(int'(commit_carrier_r), CARRIERS));
  assign access_pair = PAIR_BITS'(fold_carrier(int'(access.pair), PAIRS));
  assign access_joined = access_index[0] && active0_r[access_index][CFG0_PAIR];
  assign access_first = i_apb_psel && i_apb_penable && (apb_state_r == APB_IDLE);
  assign access_done = i_apb_psel && i_apb_penable && pready_r;
  assign write_fire = access_done && i_apb_pwrite && !pslverr_r;
  assign write_early = access_first && i_apb_pwrite && !refuse;
  assign wdata0 = i_apb_pwdata[CFG0_W-1:0];
  assign wdata1 = i_apb_pwdata[CFG1_W-1:0];
  assign wdata2 = i_apb_pwdata[CFG2_W-1:0];
  assign wdata3 = i_apb_pwdata[CFG3_W-1:0] & CFG3_FIELDS;

  // Hold the ring in place while a burst can still be addressed or retired in it
  assign ring_locked = ctrl_dma_enable_r || i_dma_status.busy;

  // Refuse unmapped, read-only, partial and illegal writes
  always_comb begin
    refuse = 1'b0;
    if (access.kind == REG_NONE) begin
      refuse = 1'b1;
    end else if (i_apb_pwrite) begin
      refuse = read_only(access.kind) || (i_apb_pstrb != 4'hf);
      unique case (access.kind)
        REG_G_GOLD: refuse = refuse || (i_apb_pwdata[LFSR_W-1:0] == '0);
        REG_G_SEARCH: refuse = refuse || (i_apb_pwdata[SEARCH_EXCLUSION_LSB+:XI_W] < EXCLUSION_MIN);
        REG_G_FLOOR: refuse = refuse || (i_apb_pwdata == '0);
        REG_G_RING_LO, REG_G_RING_HI: refuse = refuse || ring_locked;
        REG_G_RING_SIZE:
        refuse = refuse || (i_apb_pwdata[15:0] < RING_SIZE_MIN) || ring_locked ||
            (i_apb_pwdata[15:0] <= i_dma_status.wr_index) || (i_apb_pwdata[15:0] <= ring_rd_r);
        REG_G_RING_RD: refuse = refuse || (i_apb_pwdata[15:0] >= ring_size_r);
        REG_CFG0, REG_CFG1, REG_CFG2, REG_CFG3: refuse = refuse || pending_r[access_index];
        default: ;
      endcase
    end
  end

  // Read the addressed register
  always_comb begin
    read_value = '0;
    unique case (access.kind)
      REG_G_ID: read_value = ID_VALUE;
      REG_G_VERSION: read_value = VERSION_VALUE;
      REG_G_CTRL: read_value = 32'({ctrl_dma_enable_r, ctrl_enable_r});
      REG_G_GOLD: read_value = 32'(gold_code_r);
      REG_G_CAPACITY: read_value = 32'(capacity_r);
      REG_G_SEARCH: read_value = 32'(search_cfg_r);
      REG_G_FLOOR: read_value = noise_floor_r;
      REG_G_STATUS: read_value = 32'({admission_busy, i_dma_status.halted, i_table_building});
      REG_G_ERROR: read_value = 32'(error_r);
      REG_G_INT_STATUS: read_value = 32'(int_status);
      REG_G_INT_ENABLE: read_value = 32'(int_enable_r);
      REG_G_RING_LO: read_value = {ring_base_lo_r, 5'd0};
      REG_G_RING_HI: read_value = 32'(ring_base_hi_r);
      REG_G_RING_SIZE: read_value = 32'(ring_size_r);
      REG_G_RING_WR: read_value = 32'(i_dma_status.wr_index);
      REG_G_RING_RD: read_value = 32'(ring_rd_r);
      REG_G_COAL_COUNT: read_value = 32'(coal_count_r);
      REG_G_COAL_TIMER: read_value = coal_timer_r;
      REG_G_REPORTS: read_value = i_dma_status.reports;
      REG_G_REPORT_DROPS: read_value = report_drops_r;
      REG_G_PAIR_ORDER: read_value = pair_order_r[access_pair];
      REG_CFG0: read_value = 32'(shadow0_r[access_index]);
      REG_CFG1: read_value = 32'(shadow1_r[access_index]);
      REG_CFG2: read_value = 32'(shadow2_r[access_index]);
      REG_CFG3: read_value = 32'(shadow3_r[access_index]);
      REG_CSTATUS:
      read_value = 32'({
        i_thr[access.carrier].valid && !access_joined,
        pending_r[access_index],
        i_active[access.carrier]
      });
      REG_NOISE: read_value = access_joined ? '0 : i_thr[access.carrier].noise;
      REG_GAIN: read_value = 32'(i_gain[access.carrier]);
      REG_ACTIVE_CFG0: read_value = 32'(active0_r[access_index]);
      REG_COUNTER: read_value = counter_r[access_index][access.counter];
      default: read_value = '0;
    endcase
  end

  // Refuse a commit that would break a pair, checked against the other carrier as it is now
  always_comb begin
    logic [CARRIER_BITS-1:0] other;
    other = access_index ^ CARRIER_BITS'(1);
    if (access_index[0]) begin
      commit_pair_refused = shadow0_r[access_index][CFG0_PAIR] ||
          active0_r[access_index][CFG0_PAIR] || active0_r[other][CFG0_PAIR] ||
          (pending_r[other] && shadow0_r[other][CFG0_PAIR]);
    end else begin
      commit_pair_refused = shadow0_r[access_index][CFG0_PAIR] && pending_r[other];
    end
  end

  // Start the check on a COMMIT write of a carrier with no commit pending
  assign admission_start = access_first && i_apb_pwrite && (access.kind == REG_COMMIT) &&
      !refuse && i_apb_pwdata[0] && !pending_r[access_index];

  // Sequence the APB transfer, one wait state or the commit check
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= APB_IDLE;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      commit_carrier_r <= '0;
      commit_bad_fields_r <= 1'b0;
    end else begin
      unique case (apb_state_r)
        APB_IDLE: begin
          if (admission_start) begin
            apb_state_r <= APB_COMMIT;
            commit_carrier_r <= access.carrier;
            commit_bad_fields_r <= commit_pair_refused || !fields_legal(
                shadow0_r[access_index],
                shadow1_r[access_index],
                shadow2_r[access_index],
                shadow3_r[access_index]
            );
          end else if (access_first) begin
            apb_state_r <= APB_DONE;
            pready_r <= 1'b1;
            pslverr_r <= refuse;
          end
        end
        APB_COMMIT: begin
          if (admission_done) begin
            apb_state_r <= APB_DONE;
            pready_r <= 1'b1;
            pslverr_r <= 1'b0;
          end
        end
        APB_DONE: begin
          apb_state_r <= APB_IDLE;
          pready_r <= 1'b0;
          pslverr_r <= 1'b0;
        end
        default: apb_state_r <= APB_IDLE;
      endcase
    end
  end

  // Hold the read data for the completing cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else if (access_first) begin
      prdata_r <= (refuse || i_apb_pwrite) ? '0 : read_value;
    end else if (apb_state_r == APB_COMMIT) begin
      prdata_r <= '0;
    end
  end

  // Offer each carrier its new, pending or active configuration. A pair enters as its primary
  // with PAIR set, and a secondary that leaves its pair enters disabled.
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [CARRIER_BITS-1:0] index;
      logic [CFG0_W-1:0] cfg0;
      index = CARRIER_BITS'(fold_carrier(c, CARRIERS));
      cfg0 = (pending_r[index] || (c == int'(commit_carrier_r))) ? shadow0_r[index] :
          active0_r[index];
      candidate_enable[c] = cfg0[CFG0_ENABLE];
      candidate_pair[c] = cfg0[CFG0_PAIR] && (c % 2 == 0);
      candidate_rate[c] = rate_e'(cfg0[CFG0_RATE_LSB+:2]);
      candidate_nw[c] = nw_e'(cfg0[CFG0_NW_LSB+:2]);
      candidate_m[c] = seg_e'(cfg0[CFG0_M_LSB+:2]);
    end
    for (int c = 1; c < NUM_CARRIERS; c += 2) begin
      if (candidate_pair[c-1] || active0_r[CARRIER_BITS'(fold_carrier(
              c, CARRIERS
          ))][CFG0_PAIR]) begin
        candidate_enable[c] = 1'b0;
      end
    end
  end

  // The check starts one cycle after the COMMIT write so that the carrier is registered
  logic admission_go_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admission_go_r <= 1'b0;
    end else begin
      admission_go_r <= admission_start;
    end
  end

  nd_admission u_admission (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (admission_go_r),
      .i_enable  (candidate_enable),
      .i_rate    (candidate_rate),
      .i_nw      (candidate_nw),
      .i_m       (candidate_m),
      .i_pair    (candidate_pair),
      .i_capacity(capacity_r),
      .o_busy    (admission_busy),
      .o_done    (admission_done),
      .o_admitted(admission_ok)
  );

  // Decide the commit outcome
  logic commit_admitted;
  logic commit_disables;
  assign commit_disables = !shadow0_r[commit_index][CFG0_ENABLE];
  assign commit_admitted = (apb_state_r == APB_COMMIT) && admission_done && !commit_bad_fields_r &&
      (admission_ok || commit_disables);

  // Write the global registers
  assign gold_write = write_fire && (access.kind == REG_G_GOLD);
  assign enable_change = write_fire && (access.kind == REG_G_CTRL) &&
      (i_apb_pwdata[CTRL_ENABLE] != ctrl_enable_r);
  assign enable_set = enable_change && !ctrl_enable_r;
  assign enable_clear = enable_change && ctrl_enable_r;
  assign ctrl_enable_next = ctrl_enable_r ^ enable_change;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_enable_r <= 1'b0;
      ctrl_dma_enable_r <= 1'b0;
      gold_code_r <= GOLD_CODE_RESET;
      capacity_r <= nd_regs_pkg::CAPACITY_RESET;
      search_cfg_r <= {NOISE_SHIFT_RESET, SIDELOBE_RESET, EXCLUSION_RESET};
      noise_floor_r <= NOISE_FLOOR_RESET;
      int_enable_r <= '0;
      ring_base_lo_r <= '0;
      ring_base_hi_r <= '0;
    end else if (write_fire) begin
      unique case (access.kind)
        REG_G_CTRL: begin
          ctrl_enable_r <= i_apb_pwdata[CTRL_ENABLE];
          ctrl_dma_enable_r <= i_apb_pwdata[CTRL_DMA_ENABLE];
        end
        REG_G_GOLD: gold_code_r <= i_apb_pwdata[LFSR_W-1:0];
        REG_G_CAPACITY: capacity_r <= i_apb_pwdata[CAPACITY_W-1:0];
        REG_G_SEARCH: search_cfg_r <= i_apb_pwdata[SEARCH_CFG_W-1:0];
        REG_G_FLOOR: noise_floor_r <= i_apb_pwdata;
        REG_G_INT_ENABLE: int_enable_r <= i_apb_pwdata[INT_W-1:0];
        REG_G_RING_LO: ring_base_lo_r <= i_apb_pwdata[31:5];
        REG_G_RING_HI: ring_base_hi_r <= i_apb_pwdata[RING_HI_W-1:0];
        default: ;
      endcase
    end
  end

  // Write the ring and coalescing registers in the first access cycle, one cycle before PREADY.
  // nd_report_dma follows them a cycle later and forms its interrupt levels from the early copy,
  // so that the levels start from flops and still follow the write at the edge that completes it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_size_r <= RING_SIZE_RESET;
      ring_rd_r <= '0;
      coal_count_r <= COAL_COUNT_RESET;
      coal_timer_r <= '0;
    end else if (write_early) begin
      unique case (access.kind)
        REG_G_RING_SIZE: ring_size_r <= i_apb_pwdata[15:0];
        REG_G_RING_RD: ring_rd_r <= i_apb_pwdata[15:0];
        REG_G_COAL_COUNT: coal_count_r <= i_apb_pwdata[15:0];
        REG_G_COAL_TIMER: coal_timer_r <= i_apb_pwdata;
        default: ;
      endcase
    end
  end

  // Count dropped reports, a clear that meets a drop keeps the drop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_drops_r <= '0;
    end else if (write_fire && access.kind == REG_G_REPORT_DROPS) begin
      report_drops_r <= COUNT_W'(i_dma_status.drop);
    end else if (i_dma_status.drop) begin
      report_drops_r <= report_drops_r + 1'b1;
    end
  end

  // Set and clear the error bits, a new event wins
  always_comb begin
    error_set = '0;
    error_set[ERROR_AXI] = i_dma_status.error;
    error_set[ERROR_PAIR_ORDER] = i_pair_evt.valid;
    if (apb_state_r == APB_COMMIT && admission_done) begin
      error_set[ERROR_CONFIG] = commit_bad_fields_r;
      error_set[ERROR_ADMISSION] = !commit_bad_fields_r && !admission_ok && !commit_disables;
    end
    error_clear = '0;
    if (write_fire && access.kind == REG_G_ERROR) begin
      error_clear = i_apb_pwdata[ERROR_W-1:0];
    end
    error_nxt = (error_r & ~error_clear) | error_set;
    drop_nxt  = drop_r;
    if (write_fire && access.kind == REG_G_INT_STATUS && i_apb_pwdata[INT_DROP]) begin
      drop_nxt = 1'b0;
    end
    if (i_dma_status.drop) begin
      drop_nxt = 1'b1;
    end
  end

  assign int_status = {drop_r, |error_r, i_dma_status.irq_timer, i_dma_status.irq_count};
  assign int_status_nxt = {drop_nxt, |error_nxt, i_dma_status.irq_timer, i_dma_status.irq_count};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
      drop_r <= 1'b0;
      axi_err_clear_r <= 1'b0;
      irq_r <= 1'b0;
    end else begin
      error_r <= error_nxt;
      drop_r <= drop_nxt;
      axi_err_clear_r <= error_r[ERROR_AXI] && !error_nxt[ERROR_AXI];
      irq_r <= |(int_status_nxt & int_enable_r);
    end
  end

  // Sequence the restarts of each pair
  for (genvar k = 0; k < PAIRS; k++) begin : g_pairs
    localparam int unsigned P = 2 * k;
    localparam int unsigned S = 2 * k + 1;

    nd_pair_restart u_pair_restart (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_ctrl_enable       (ctrl_enable_r),
        .i_gold_write        (gold_write),
        .i_enable_set        (enable_set),
        .i_enable_clear      (enable_clear),
        .i_primary_beat      (i_beat[P]),
        .i_secondary_beat    (i_beat[S]),
        .i_primary_boundary  (i_commit_ready[P]),
        .i_primary_running   (i_active[P]),
        .i_primary_restarting(restart_r[P]),
        .i_pending           (pending_r[P]),
        .i_primary_pair      (active0_r[P][CFG0_PAIR]),
        .i_primary_pair_next (pair_next[k]),
        .i_commit_pair       (shadow0_r[P][CFG0_PAIR]),
        .o_beat_commit       (beat_commit[k]),
        .o_primary_restart   (primary_restart[k]),
        .o_take_commit       (take_commit[k]),
        .o_secondary_restart (secondary_restart[k]),
        .o_secondary_release (secondary_release[k])
    );

    // Find what the pair is after this edge. A commit of a pair applied with CTRL.ENABLE clear
    // restarts both carriers at once.
    always_comb begin
      logic primary_pair_commit;
      primary_pair_commit = apply[P] && !ctrl_enable_r &&
          (active0_r[P][CFG0_PAIR] || shadow0_r[P][CFG0_PAIR]);
      primary_next0[k] = apply[P] ? shadow0_r[P] : active0_r[P];
      primary_next1[k] = apply[P] ? shadow1_r[P] : active1_r[P];
      primary_next2[k] = apply[P] ? shadow2_r[P] : active2_r[P];
      primary_next3[k] = apply[P] ? shadow3_r[P] : active3_r[P];
      pair_next[k] = primary_next0[k][CFG0_PAIR];
      joined[k] = active0_r[S][CFG0_PAIR];
      secondary_update[k] = secondary_restart[k] || secondary_release[k] || primary_pair_commit;
      joined_next[k] = secondary_update[k] ? pair_next[k] : joined[k];
    end
  end

  // Apply a pending commit where the ingress allows it, unless the carrier restarts. A commit of
  // a pair with CTRL.ENABLE set waits for the restart beat instead.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      apply[c] = i_commit_ready[c] && pending_r[c] && !restart_r[c];
      if (c % 2 == 0) begin
        apply[c] = take_commit[c/2] || (apply[c] && !beat_commit[c/2]);
      end
    end
  end

  // Restart on a commit, a code write or a CTRL.ENABLE change. A carrier of a pair with
  // CTRL.ENABLE set restarts at the pair's beats, and every carrier stops at once.
  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      logic in_pair;
      in_pair = (c % 2 == 0) ? pair_next[c/2] : joined_next[c/2];
      restart_nxt[c] = apply[c] || (gold_write && !(ctrl_enable_r && in_pair)) ||
          (enable_change && !(enable_set && in_pair));
      if (c % 2 == 0) begin
        restart_nxt[c] = restart_nxt[c] || primary_restart[c/2];
      end else begin
        restart_nxt[c] = restart_nxt[c] || secondary_update[c/2];
      end
    end
  end

  // Write shadows, apply pending commits and restart carriers. A secondary takes the primary's
  // configuration at its restart into the pair and the reset configuration at its restart out.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < CARRIERS; c++) begin
        shadow0_r[c] <= CFG0_RESET;
        shadow1_r[c] <= CFG1_RESET;
        shadow2_r[c] <= CFG2_RESET;
        shadow3_r[c] <= CFG3_RESET;
        active0_r[c] <= CFG0_RESET;
        active1_r[c] <= CFG1_RESET;
        active2_r[c] <= CFG2_RESET;
        active3_r[c] <= CFG3_RESET;
        pending_r[c] <= 1'b0;
        restart_r[c] <= 1'b0;
        started_r[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        if (write_fire && access_index == CARRIER_BITS'(c)) begin
          unique case (access.kind)
            REG_CFG0: shadow0_r[c] <= wdata0;
            REG_CFG1: shadow1_r[c] <= wdata1;
            REG_CFG2: shadow2_r[c] <= wdata2;
            REG_CFG3: shadow3_r[c] <= wdata3;
            default:  ;
          endcase
        end
        if (c % 2 == 1 && secondary_update[c/2]) begin
          active0_r[c] <= pair_next[c/2] ? primary_next0[c/2] : CFG0_RESET;
          active1_r[c] <= pair_next[c/2] ? primary_next1[c/2] : CFG1_RESET;
          active2_r[c] <= pair_next[c/2] ? primary_next2[c/2] : CFG2_RESET;
          active3_r[c] <= pair_next[c/2] ? primary_next3[c/2] : CFG3_RESET;
        end else if (apply[c]) begin
          active0_r[c] <= shadow0_r[c];
          active1_r[c] <= shadow1_r[c];
          active2_r[c] <= shadow2_r[c];
          active3_r[c] <= shadow3_r[c];
        end
        if (apply[c]) begin
          pending_r[c] <= 1'b0;
        end else if (commit_admitted && commit_index == CARRIER_BITS'(c)) begin
          pending_r[c] <= 1'b1;
        end
        restart_r[c] <= restart_nxt[c];
        if (restart_nxt[c]) begin
          started_r[c] <= ctrl_enable_next;
        end
      end
    end
  end

  // Pulse the table build after reset and on every gateway code write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_r <= 1'b0;
      build_after_reset_r <= 1'b1;
    end else begin
      build_r <= build_after_reset_r || gold_write;
      build_after_reset_r <= 1'b0;
    end
  end

  // Count carrier events
  nd_carrier_counters #(
      .CARRIERS    (CARRIERS),
      .NUM_COUNTERS(NUM_COUNTERS),
      .COUNT_W     (COUNT_W),
      .INDEX_W     (3)
  ) u_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_evt_pti         (i_evt_pti),
      .i_evt_mdp         (i_evt_mdp),
      .i_evt_reject      (i_evt_reject),
      .i_evt_drop_hyp_s  (i_evt_drop_hyp_s),
      .i_evt_drop_hyp_v  (i_evt_drop_hyp_v),
      .i_evt_drop_cand_p (i_evt_drop_cand_p),
      .i_evt_drop_cand_c (i_evt_drop_cand_c),
      .i_evt_discard     (i_evt_discard),
      .i_evt_overflow    (i_evt_overflow),
      .i_clear           (write_fire && access.kind == REG_COUNTER),
      .i_clear_carrier   (access.carrier),
      .i_clear_index     (access.counter),
      .i_evt_pair        (i_pair_evt),
      .i_clear_pair      (write_fire && access.kind == REG_G_PAIR_ORDER),
      .i_clear_pair_index(access_pair),
      .o_count           (counter_r),
      .o_pair_count      (pair_order_r)
  );

  // Drive the outputs
  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [CARRIER_BITS-1:0] index;
      index = CARRIER_BITS'(fold_carrier(c, CARRIERS));
      o_cfg[c] = unpack_cfg(active0_r[index], active1_r[index], active2_r[index], active3_r[index]);
      o_cfg[c].enable = active0_r[index][CFG0_ENABLE] && started_r[index];
      o_restart[c] = restart_r[index];
    end
  end

  always_comb begin
    o_glb.enable = ctrl_enable_r;
    o_glb.dma_enable = ctrl_dma_enable_r;
    o_glb.gold_code = gold_code_r;
    o_glb.capacity = capacity_r;
    o_glb.exclusion = search_cfg_r[SEARCH_EXCLUSION_LSB+:XI_W];
    o_glb.sidelobe = search_cfg_r[SEARCH_SIDELOBE_LSB+:FRAC_W];
    o_glb.noise_shift = search_cfg_r[SEARCH_NOISE_SHIFT_LSB+:3];
    o_glb.noise_floor = noise_floor_r;
    o_glb.ring_base = {ring_base_hi_r, ring_base_lo_r, 5'd0};
    o_glb.ring_size = ring_size_r;
    o_glb.ring_rd = ring_rd_r;
    o_glb.coal_count = coal_count_r;
    o_glb.coal_timer = coal_timer_r;
  end

  assign o_apb_pready = pready_r && i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r && i_rst_n;
  assign o_build = build_r;
  assign o_axi_err_clear = axi_err_clear_r;
  assign o_irq = irq_r && i_rst_n;

  // Protection and byte-offset bits carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{i_apb_pprot, i_apb_paddr[1:0]};

  // Check the size of the carrier registers
  if ((CARRIERS < 2) || (CARRIERS > NUM_CARRIERS) || ((CARRIERS & (CARRIERS - 1)) != 0))
  begin : g_carriers_check
    $error("nd_regs: CARRIERS must be a power of two from 2 to %0d", NUM_CARRIERS);
  end

`ifndef SYNTHESIS
  // Check the APB handshake and the commit bound
  int unsigned wait_cycles;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(i_apb_psel && i_apb_penable) || pready_r) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  a_pready_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_cycles <= 64);
  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pready_r |=> !pready_r);
  a_penable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && i_apb_penable && !pready_r |=>
      $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ));
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

`endif

endmodule
