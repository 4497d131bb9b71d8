// Noddy-RACH register map

package nd_regs_pkg;

  localparam int unsigned REG_ADDR_W = 12;

  // Global registers
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_GOLD_CODE = 12'h00c;
  localparam logic [REG_ADDR_W-1:0] REG_CAPACITY = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_SEARCH_CFG = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_NOISE_FLOOR = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h01c;
  localparam logic [REG_ADDR_W-1:0] REG_ERROR = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_INT_STATUS = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_INT_ENABLE = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_LO = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_HI = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_RING_SIZE = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_RING_WR = 12'h03c;
  localparam logic [REG_ADDR_W-1:0] REG_RING_RD = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_COAL_COUNT = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_COAL_TIMER = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_REPORTS = 12'h04c;
  localparam logic [REG_ADDR_W-1:0] REG_REPORT_DROPS = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_PAIR_ORDER_BASE = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_PAIR_ORDER_LAST = 12'h07c;

  // Per-carrier block, base + carrier * stride
  localparam logic [REG_ADDR_W-1:0] REG_CARRIER_BASE = 12'h100;
  localparam logic [REG_ADDR_W-1:0] REG_CARRIER_STRIDE = 12'h040;
  localparam logic [5:0] REG_C_CFG0 = 6'h00;
  localparam logic [5:0] REG_C_CFG1 = 6'h04;
  localparam logic [5:0] REG_C_CFG2 = 6'h08;
  localparam logic [5:0] REG_C_COMMIT = 6'h0c;
  localparam logic [5:0] REG_C_STATUS = 6'h10;
  localparam logic [5:0] REG_C_NOISE = 6'h14;
  localparam logic [5:0] REG_C_GAIN = 6'h18;
  localparam logic [5:0] REG_C_ACTIVE_CFG0 = 6'h1c;
  localparam logic [5:0] REG_C_DETECTS = 6'h20;
  localparam logic [5:0] REG_C_MDPS = 6'h24;
  localparam logic [5:0] REG_C_REJECTS = 6'h28;
  localparam logic [5:0] REG_C_DROPPED_HYPS = 6'h2c;
  localparam logic [5:0] REG_C_DROPPED_CANDS = 6'h30;
  localparam logic [5:0] REG_C_DISCARDS = 6'h34;
  localparam logic [5:0] REG_C_OVERFLOWS = 6'h38;
  localparam logic [5:0] REG_C_CFG3 = 6'h3c;

  // Fixed values
  localparam logic [31:0] ID_VALUE = 32'h4e44_5241;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0100;

  // Reset values
  localparam logic [12:0] GOLD_CODE_RESET = 13'd1;
  localparam logic [15:0] CAPACITY_RESET = 16'd332;
  localparam logic [7:0] EXCLUSION_RESET = 8'h30;
  localparam logic [7:0] EXCLUSION_MIN = 8'h30;
  localparam logic [7:0] SIDELOBE_RESET = 8'h40;
  localparam logic [2:0] NOISE_SHIFT_RESET = 3'd4;
  localparam logic [31:0] NOISE_FLOOR_RESET = 32'd1;
  localparam logic [15:0] RING_SIZE_RESET = 16'd16;
  localparam logic [15:0] COAL_COUNT_RESET = 16'd1;
  localparam logic [15:0] GAIN_INIT_RESET = 16'h1000;
  localparam logic [7:0] AGC_TARGET_RESET = 8'h50;
  localparam logic [7:0] XI_CPRE_RESET = 8'h30;
  localparam logic [7:0] XI_CUW_RESET = 8'h30;
  localparam logic [7:0] XI_VER_RESET = 8'h30;
  localparam logic [11:0] NEARFAR_RESET = 12'd0;
  localparam logic [4:0] R_RESET = 5'd8;
  localparam logic [3:0] NMD_RESET = 4'd1;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_DMA_ENABLE = 1;

  // SEARCH_CFG fields
  localparam int unsigned SEARCH_EXCLUSION_LSB = 0;
  localparam int unsigned SEARCH_SIDELOBE_LSB = 8;
  localparam int unsigned SEARCH_NOISE_SHIFT_LSB = 16;

  // STATUS fields
  localparam int unsigned STATUS_TABLE_BUILDING = 0;
  localparam int unsigned STATUS_DMA_HALTED = 1;
  localparam int unsigned STATUS_ADMISSION_BUSY = 2;

  // ERROR fields, write one to clear
  localparam int unsigned ERROR_ADMISSION = 0;
  localparam int unsigned ERROR_AXI = 1;
  localparam int unsigned ERROR_CONFIG = 2;
  localparam int unsigned ERROR_PAIR_ORDER = 3;

  // INT_STATUS and INT_ENABLE fields
  localparam int unsigned INT_COUNT = 0;
  localparam int unsigned INT_TIMER = 1;
  localparam int unsigned INT_ERROR = 2;
  localparam int unsigned INT_DROP = 3;
  localparam int unsigned INT_W = 4;

  // Carrier CFG0 fields
  localparam int unsigned CFG0_ENABLE = 0;
  localparam int unsigned CFG0_RATE_LSB = 1;
  localparam int unsigned CFG0_NW_LSB = 3;
  localparam int unsigned CFG0_M_LSB = 5;
  localparam int unsigned CFG0_R_LSB = 7;
  localparam int unsigned CFG0_NMD_LSB = 12;
  localparam int unsigned CFG0_PAIR = 16;

  // Carrier CFG1 fields
  localparam int unsigned CFG1_XI_CPRE_LSB = 0;
  localparam int unsigned CFG1_XI_CUW_LSB = 8;
  localparam int unsigned CFG1_AGC_TARGET_LSB = 16;
  localparam int unsigned CFG1_AGC_FREEZE = 24;

  // Carrier CFG2 fields
  localparam int unsigned CFG2_GAIN_INIT_LSB = 0;
  localparam int unsigned CFG2_OFFSET_LSB = 16;

  // Carrier CFG3 fields
  localparam int unsigned CFG3_XI_VER_LSB = 0;
  localparam int unsigned CFG3_NEARFAR_LSB = 16;

  // Carrier STATUS fields
  localparam int unsigned CSTATUS_ACTIVE = 0;
  localparam int unsigned CSTATUS_PENDING = 1;
  localparam int unsigned CSTATUS_NOISE_VALID = 2;

  // Admission arithmetic
  localparam int unsigned ADMIT_FRAC = 16;
  localparam int unsigned ADMIT_CEILING = 62259;
  localparam int unsigned ADMIT_PASS_EXTRA = 25;
  localparam int unsigned ADMIT_GAP = 64;
  localparam int unsigned ADMIT_ACC_W = 40;

endpackage
