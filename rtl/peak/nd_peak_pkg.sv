// Noise and peak types

package nd_peak_pkg;

  import nd_pkg::*;

  // Ownership table
  localparam int unsigned OWN_ENTRIES = NUM_CTX + NUM_TOMBS;

  // Statistic stream
  localparam int unsigned LANES = 4;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned LAST_HYP = NUM_HYPS - 1;
  localparam int unsigned JOB_STATS = NUM_HYPS * NUM_SIGS;
  localparam int unsigned STAT_COUNT_W = 12;

  // Noise estimator
  localparam int unsigned EXCLUDE_LIMIT = JOB_STATS / 2;
  localparam int unsigned MEAN_SPLIT = NOISE_SUM_W / 2;

  // Peak manager
  localparam int unsigned FLUSH_HYPS = 3;
  localparam int unsigned FLUSH_BEATS = FLUSH_HYPS * GROUPS;
  localparam int unsigned LIST_DEPTH = MAX_CAND;

  // Job end or abort, one slot
  typedef struct packed {
    logic valid;
    logic slot;
  } job_mark_t;

  // One group of four statistics inside the peak manager
  typedef struct packed {
    logic                         valid;
    logic                         slot;
    logic                         epoch;
    logic [HYP_W-1:0]             h;
    logic [1:0]                   group;
    logic [LANES-1:0][STAT_W-1:0] t;
  } beat_t;

  // Peak decision for hypothesis h of one group
  typedef struct packed {
    logic                            valid;
    logic                            slot;
    logic                            epoch;
    logic [HYP_W-1:0]                h;
    logic [1:0]                      group;
    logic [LANES-1:0]                cand;
    logic [LANES-1:0]                hit;
    logic [LANES-1:0][OWN_IDX_W-1:0] hit_idx;
    logic [LANES-1:0][STAT_W-1:0]    t;
  } decision_t;

endpackage
