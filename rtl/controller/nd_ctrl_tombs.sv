// Tombstone table

module nd_ctrl_tombs
  import nd_pkg::*;
#(
    parameter  int unsigned TOMBSTONES = NUM_TOMBS,
    localparam int unsigned TOMB_BITS  = $clog2(TOMBSTONES)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_restart      [NUM_CARRIERS],
    input  wr_pos_t                  i_wr_pos       [NUM_CARRIERS],
    input  logic                     i_insert_valid,
    input  own_t                     i_insert_own,
    input  nw_e                      i_insert_nw,
    input  logic    [CHIP_POS_W-1:0] i_insert_expiry,
    input  logic    [CHIP_POS_W-1:0] i_insert_cap,
    input  logic                     i_renew_valid,
    input  logic    [ TOMB_BITS-1:0] i_renew_idx,
    output own_t                     o_tomb         [  TOMBSTONES]
);

  logic [TOMBSTONES-1:0] valid_r;
  logic [TOMBSTONES-1:0] gen_r;
  logic [CARRIER_W-1:0] carrier_r[TOMBSTONES];
  logic [SIG_W-1:0] sig_r[TOMBSTONES];
  logic [HALF_POS_W-1:0] pos_r[TOMBSTONES];
  nw_e nw_r[TOMBSTONES];
  logic [CHIP_POS_W-1:0] expiry_r[TOMBSTONES];
  logic [CHIP_POS_W-1:0] cap_r[TOMBSTONES];
  logic [TOMB_BITS-1:0] place_r;

  logic renew1_valid_r;
  logic [TOMB_BITS-1:0] renew1_idx_r;
  logic renew1_gen_r;
  logic [CARRIER_W-1:0] renew1_carrier_r;
  nw_e renew1_nw_r;
  logic renew2_valid_r;
  logic [TOMB_BITS-1:0] renew2_idx_r;
  logic renew2_gen_r;
  logic [CHIP_POS_W-1:0] renew2_expiry_r;
  logic [CHIP_POS_W-1:0] renew2_cap_r;
  logic renew3_valid_r;
  logic [TOMB_BITS-1:0] renew3_idx_r;
  logic renew3_gen_r;
  logic [CHIP_POS_W-1:0] renew3_expiry_r;
  logic [CHIP_POS_W-1:0] renew_cap_diff;
  logic [CHIP_POS_W-1:0] renew_old_diff;
  logic renew_write;

  logic [TOMB_BITS-1:0] scan_r;
  logic scan1_valid_r;
  logic [TOMB_BITS-1:0] scan1_idx_r;
  logic scan1_gen_r;
  logic [CARRIER_W-1:0] scan1_carrier_r;
  logic scan2_valid_r;
  logic [TOMB_BITS-1:0] scan2_idx_r;
  logic scan2_gen_r;
  logic [CHIP_POS_W-1:0] scan2_chip_r;
  logic [CHIP_POS_W-1:0] scan_diff;
  logic expire;

  // Renew in three steps: now plus two words, cap, later than the old expiry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      renew1_valid_r <= 1'b0;
      renew2_valid_r <= 1'b0;
      renew3_valid_r <= 1'b0;
    end else begin
      renew1_valid_r <= i_renew_valid && valid_r[i_renew_idx];
      renew2_valid_r <= renew1_valid_r;
      renew3_valid_r <= renew2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    renew1_idx_r <= i_renew_idx;
    renew1_gen_r <= gen_r[i_renew_idx];
    renew1_carrier_r <= carrier_r[i_renew_idx];
    renew1_nw_r <= nw_r[i_renew_idx];
    renew2_idx_r <= renew1_idx_r;
    renew2_gen_r <= renew1_gen_r;
    renew2_expiry_r <= i_wr_pos[renew1_carrier_r].chip + CHIP_POS_W'({nw_chips(renew1_nw_r), 1'b0});
    renew2_cap_r <= cap_r[renew1_idx_r];
    renew3_idx_r <= renew2_idx_r;
    renew3_gen_r <= renew2_gen_r;
    renew3_expiry_r <= renew_cap_diff[CHIP_POS_W-1] ? renew2_expiry_r : renew2_cap_r;
  end

  assign renew_cap_diff = renew2_expiry_r - renew2_cap_r;
  assign renew_old_diff = renew3_expiry_r - expiry_r[renew3_idx_r];
  assign renew_write = renew3_valid_r && valid_r[renew3_idx_r] &&
      (gen_r[renew3_idx_r] == renew3_gen_r) && !renew_old_diff[CHIP_POS_W-1] &&
      (renew_old_diff != '0);

  // Scan one tombstone a cycle for expiry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r        <= '0;
      scan1_valid_r <= 1'b0;
      scan2_valid_r <= 1'b0;
    end else begin
      scan_r        <= (32'(scan_r) == TOMBSTONES - 1) ? '0 : scan_r + 1'b1;
      scan1_valid_r <= valid_r[scan_r];
      scan2_valid_r <= scan1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scan1_idx_r     <= scan_r;
    scan1_gen_r     <= gen_r[scan_r];
    scan1_carrier_r <= carrier_r[scan_r];
    scan2_idx_r     <= scan1_idx_r;
    scan2_gen_r     <= scan1_gen_r;
    scan2_chip_r    <= i_wr_pos[scan1_carrier_r].chip;
  end

  // Expire once the chip count passes the expiry
  assign scan_diff = expiry_r[scan2_idx_r] - scan2_chip_r;
  assign expire = scan2_valid_r && (gen_r[scan2_idx_r] == scan2_gen_r) && scan_diff[CHIP_POS_W-1] &&
      !(renew_write && renew3_idx_r == scan2_idx_r);

  // Update valid bits and the placement pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      gen_r   <= '0;
      place_r <= '0;
    end else begin
      for (int i = 0; i < TOMBSTONES; i++) begin
        if (i_insert_valid && place_r == TOMB_BITS'(i)) begin
          valid_r[i] <= i_insert_own.valid;
          gen_r[i]   <= !gen_r[i];
        end else if (i_restart[carrier_r[i]]) begin
          valid_r[i] <= 1'b0;
        end else if (expire && scan2_idx_r == TOMB_BITS'(i)) begin
          valid_r[i] <= 1'b0;
        end
      end
      if (i_insert_valid) begin
        place_r <= (32'(place_r) == TOMBSTONES - 1) ? '0 : place_r + 1'b1;
      end
    end
  end

  // Write tombstone fields
  always_ff @(posedge i_clk) begin
    if (i_insert_valid) begin
      carrier_r[place_r] <= i_insert_own.carrier;
      sig_r[place_r]     <= i_insert_own.sig;
      pos_r[place_r]     <= i_insert_own.pos;
      nw_r[place_r]      <= i_insert_nw;
      cap_r[place_r]     <= i_insert_cap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_insert_valid) begin
      expiry_r[place_r] <= i_insert_expiry;
    end else if (renew_write) begin
      expiry_r[renew3_idx_r] <= renew3_expiry_r;
    end
  end

  // Publish tombstones
  always_comb begin
    for (int i = 0; i < TOMBSTONES; i++) begin
      o_tomb[i].valid   = valid_r[i];
      o_tomb[i].carrier = carrier_r[i];
      o_tomb[i].sig     = sig_r[i];
      o_tomb[i].pos     = pos_r[i];
    end
  end

`ifndef SYNTHESIS
  // Check the scan pipeline only carries valid entries
  a_scan_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan2_valid_r |-> $past(scan1_valid_r));

  // Check an insert carries a valid entry
  a_insert_valid :
  assert property (@(posedge i_clk) !i_rst_n || !i_insert_valid || i_insert_own.valid);

  // Check the pointer range
  a_place_range :
  assert property (@(posedge i_clk) !i_rst_n || 32'(place_r) < TOMBSTONES);
`endif

endmodule
