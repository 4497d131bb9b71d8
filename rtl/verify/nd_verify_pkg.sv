// Verification engine types

package nd_verify_pkg;

  import nd_pkg::*;

  // Context start from the controller
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [CARRIER_W-1:0]  carrier;
    logic [SIG_W-1:0]      sig;
    logic [HYP_W-1:0]      h;
    logic [CHIP_POS_W-1:0] base_chip;  // chip of verification word 1 = S_k + N_W
    nw_e                   nw;
    seg_e                  m;
    logic [R_W-1:0]        r;
    logic                  paired;     // verifies both branches, carrier is the primary
  } ctx_init_t;

  // Word-end statistics of one context
  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [R_W-1:0]           word;      // 1..R
    logic [STAT_W-1:0]        t_early;   // word code
    logic [STAT_W-1:0]        t_ontime;
    logic [STAT_W-1:0]        t_late;
    logic [STAT_W-1:0]        u_early;   // CUW code
    logic [STAT_W-1:0]        u_ontime;
    logic [STAT_W-1:0]        u_late;
    logic signed [DPDI_W-1:0] s_re;      // on-time word-code DPDI sum
    logic signed [DPDI_W-1:0] s_im;
    logic signed [DPDI_W-1:0] su_re;     // on-time CUW-code DPDI sum
    logic signed [DPDI_W-1:0] su_im;
  } word_stat_t;

endpackage
