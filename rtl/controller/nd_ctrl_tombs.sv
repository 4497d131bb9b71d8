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
    output own_t                     o_tomb         [  TOMBSTONES],
    output logic                     o_placed       [  TOMBSTONES]
);

  // Table entries
  logic [TOMBSTONES-1:0] valid_r;
  logic [TOMBSTONES-1:0] gen_r;
  logic [CARRIER_W-1:0] carrier_r[TOMBSTONES];
  logic [SIG_W-1:0] sig_r[TOMBSTONES];
  logic [HALF_POS_W-1:0] pos_r[TOMBSTONES];
  nw_e nw_r[TOMBSTONES];
  logic [CHIP_POS_W-1:0] expiry_r[TOMBSTONES];
  logic [CHIP_POS_W-1:0] cap_r[TOMBSTONES];

  // Placement order, a queue of entry numbers from the earliest placed. Each valid entry has one
  // valid slot, so when every entry is valid the queue has no gap and its head is the earliest.
  logic [TOMBSTONES-1:0] order_valid_r;
  logic [TOMB_BITS-1:0] order_idx_r[TOMBSTONES];
  logic [CARRIER_W-1:0] order_carrier_r[TOMBSTONES];
  logic [TOMBSTONES-1:0] order_clear;
  logic [TOMBSTONES-1:0] order_shift;
  logic order_gap;
  logic full;
  logic [TOMB_BITS-1:0] place;
  logic insert;

  // Renew pipeline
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
  logic [CHIP_POS_W-1:0] renew3_old_r;
  logic renew4_valid_r;
  logic [TOMB_BITS-1:0] renew4_idx_r;
  logic renew4_gen_r;
  logic [CHIP_POS_W-1:0] renew4_expiry_r;
  logic renew4_later_r;

  logic [CHIP_POS_W-1:0] renew_cap_diff;
  logic [CHIP_POS_W-1:0] renew_old_diff;
  logic [CHIP_POS_W-1:0] renew_ahead_diff;
  logic renew_write;
  logic renew_store;

  // Scan pipeline
  logic [TOMB_BITS-1:0] scan_r;
  logic scan1_valid_r;
  logic [TOMB_BITS-1:0] scan1_idx_r;
  logic scan1_gen_r;
  logic [CARRIER_W-1:0] scan1_carrier_r;
  logic scan2_valid_r;
  logic [TOMB_BITS-1:0] scan2_idx_r;
  logic scan2_gen_r;
  logic [CHIP_POS_W-1:0] scan2_chip_r;
  logic [CHIP_POS_W-1:0] scan2_expiry_r;
  logic scan3_valid_r;
  logic [TOMB_BITS-1:0] scan3_idx_r;
  logic scan3_gen_r;
  logic scan3_late_r;
  logic [CHIP_POS_W-1:0] scan_diff;
  logic [CHIP_POS_W-1:0] scan_ahead_diff;
  logic expire;

  // Place no tombstone for an ending in its carrier's restart cycle, because the restart turns it
  // into a reject. The placed output still flags the entry it would take, which keeps the restart
  // input off the output.
  assign insert = i_insert_valid && !i_restart[i_insert_own.carrier];

  // Drop a renew or a scan of an entry that is placed anew. An entry can be freed and placed
  // twice within the pipeline, which brings its generation bit back.
  function automatic logic placed(logic [TOMB_BITS-1:0] idx);
    return insert && place == idx;
  endfunction

  // Step the renew pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      renew1_valid_r <= 1'b0;
      renew2_valid_r <= 1'b0;
      renew3_valid_r <= 1'b0;
      renew4_valid_r <= 1'b0;
    end else begin
      renew1_valid_r <= i_renew_valid && valid_r[i_renew_idx] && !placed(i_renew_idx);
      renew2_valid_r <= renew1_valid_r && !placed(renew1_idx_r);
      renew3_valid_r <= renew2_valid_r && !placed(renew2_idx_r);
      renew4_valid_r <= renew3_valid_r && !placed(renew3_idx_r);
    end
  end

  // Scan one tombstone a cycle for expiry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r        <= '0;
      scan1_valid_r <= 1'b0;
      scan2_valid_r <= 1'b0;
      scan3_valid_r <= 1'b0;
    end else begin
      scan_r        <= (32'(scan_r) == TOMBSTONES - 1) ? '0 : scan_r + 1'b1;
      scan1_valid_r <= valid_r[scan_r] && !placed(scan_r);
      scan2_valid_r <= scan1_valid_r && !placed(scan1_idx_r);
      scan3_valid_r <= scan2_valid_r && !placed(scan2_idx_r);
    end
  end

  // Renew in four steps: now plus two words, cap, compare with the old expiry, write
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
    renew4_idx_r <= renew3_idx_r;
    renew4_gen_r <= renew3_gen_r;
    renew4_expiry_r <= renew3_expiry_r;
  end

  assign renew_cap_diff = renew2_expiry_r - renew2_cap_r;

  // A renew of the same tombstone one or two steps ahead can write the expiry after it was
  // read, so its value is forwarded in both steps.
  always_ff @(posedge i_clk) begin
    if (renew_store && renew4_idx_r == renew2_idx_r) begin
      renew3_old_r <= renew4_expiry_r;
    end else begin
      renew3_old_r <= expiry_r[renew2_idx_r];
    end
  end

  assign renew_old_diff   = renew3_expiry_r - renew3_old_r;
  assign renew_ahead_diff = renew3_expiry_r - renew4_expiry_r;

  always_ff @(posedge i_clk) begin
    if (renew_store && renew4_idx_r == renew3_idx_r) begin
      renew4_later_r <= !renew_ahead_diff[CHIP_POS_W-1] && (renew3_expiry_r != renew4_expiry_r);
    end else begin
      renew4_later_r <= !renew_old_diff[CHIP_POS_W-1] && (renew3_expiry_r != renew3_old_r);
    end
  end

  // Write only a later expiry, and only to the same entry. An insert in the same cycle wins.
  assign renew_write = renew4_valid_r && valid_r[renew4_idx_r] &&
      (gen_r[renew4_idx_r] == renew4_gen_r) && renew4_later_r;
  assign renew_store = renew_write && !insert;

  // Read the expiry a step ahead of the compare
  always_ff @(posedge i_clk) begin
    scan1_idx_r     <= scan_r;
    scan1_gen_r     <= gen_r[scan_r];
    scan1_carrier_r <= carrier_r[scan_r];
    scan2_idx_r     <= scan1_idx_r;
    scan2_gen_r     <= scan1_gen_r;
    scan2_chip_r    <= i_wr_pos[scan1_carrier_r].chip;
    if (renew_store && renew4_idx_r == scan1_idx_r) begin
      scan2_expiry_r <= renew4_expiry_r;
    end else begin
      scan2_expiry_r <= expiry_r[scan1_idx_r];
    end
  end

  // Compare with the chip count, taking a renew written meanwhile
  assign scan_diff       = scan2_expiry_r - scan2_chip_r;
  assign scan_ahead_diff = renew4_expiry_r - scan2_chip_r;

  always_ff @(posedge i_clk) begin
    scan3_idx_r <= scan2_idx_r;
    scan3_gen_r <= scan2_gen_r;
    if (renew_store && renew4_idx_r == scan2_idx_r) begin
      scan3_late_r <= scan_ahead_diff[CHIP_POS_W-1];
    end else begin
      scan3_late_r <= scan_diff[CHIP_POS_W-1];
    end
  end

  // Expire once the chip count passes the expiry
  assign expire = scan3_valid_r && (gen_r[scan3_idx_r] == scan3_gen_r) && scan3_late_r &&
      !(renew_write && renew4_idx_r == scan3_idx_r);

  // Take the lowest free entry, else the earliest placed
  assign full = &valid_r;

  always_comb begin
    place = order_idx_r[0];
    for (int i = TOMBSTONES - 1; i >= 0; i--) begin
      if (!valid_r[i]) place = TOMB_BITS'(i);
    end
  end

  // Free a slot whenever its entry is cleared, as the valid bits below do
  always_comb begin
    for (int k = 0; k < TOMBSTONES; k++) begin
      order_clear[k] = i_restart[order_carrier_r[k]] || (expire && scan3_idx_r == order_idx_r[k]);
    end
  end

  // Close the first gap each cycle, and move the whole queue up to replace its head
  always_comb begin
    order_gap = insert && full;
    for (int k = 0; k < TOMBSTONES; k++) begin
      order_gap = order_gap || !order_valid_r[k];
      order_shift[k] = order_gap;
    end
  end

  // Append each placed entry at the tail
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_valid_r <= '0;
    end else begin
      for (int k = 0; k < TOMBSTONES - 1; k++) begin
        if (order_shift[k]) begin
          order_valid_r[k] <= order_valid_r[k+1] && !order_clear[k+1];
        end else begin
          order_valid_r[k] <= order_valid_r[k] && !order_clear[k];
        end
      end
      if (order_shift[TOMBSTONES-1]) begin
        order_valid_r[TOMBSTONES-1] <= insert;
      end else begin
        order_valid_r[TOMBSTONES-1] <= order_valid_r[TOMBSTONES-1] && !order_clear[TOMBSTONES-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < TOMBSTONES - 1; k++) begin
      if (order_shift[k]) begin
        order_idx_r[k]     <= order_idx_r[k+1];
        order_carrier_r[k] <= order_carrier_r[k+1];
      end
    end
    if (order_shift[TOMBSTONES-1]) begin
      order_idx_r[TOMBSTONES-1]     <= place;
      order_carrier_r[TOMBSTONES-1] <= i_insert_own.carrier;
    end
  end

  // Update valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      gen_r   <= '0;
    end else begin
      for (int i = 0; i < TOMBSTONES; i++) begin
        if (insert && place == TOMB_BITS'(i)) begin
          valid_r[i] <= i_insert_own.valid;
          gen_r[i]   <= !gen_r[i];
        end else if (i_restart[carrier_r[i]]) begin
          valid_r[i] <= 1'b0;
        end else if (expire && scan3_idx_r == TOMB_BITS'(i)) begin
          valid_r[i] <= 1'b0;
        end
      end
    end
  end

  // Write tombstone fields
  always_ff @(posedge i_clk) begin
    if (insert) begin
      carrier_r[place] <= i_insert_own.carrier;
      sig_r[place]     <= i_insert_own.sig;
      pos_r[place]     <= i_insert_own.pos;
      nw_r[place]      <= i_insert_nw;
      cap_r[place]     <= i_insert_cap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      expiry_r[place] <= i_insert_expiry;
    end else if (renew_write) begin
      expiry_r[renew4_idx_r] <= renew4_expiry_r;
    end
  end

  // Publish tombstones
  always_comb begin
    for (int i = 0; i < TOMBSTONES; i++) begin
      o_tomb[i].valid   = valid_r[i];
      o_tomb[i].carrier = carrier_r[i];
      o_tomb[i].sig     = sig_r[i];
      o_tomb[i].pos     = pos_r[i];
      o_placed[i]       = i_insert_valid && place == TOMB_BITS'(i);
    end
  end

`ifndef SYNTHESIS
  logic [CHIP_POS_W-1:0] scan3_chip_r;
  logic [CHIP_POS_W-1:0] check_scan_diff;
  logic [CHIP_POS_W-1:0] check_renew_diff;

  always_ff @(posedge i_clk) begin
    scan3_chip_r <= scan2_chip_r;
  end

  assign check_scan_diff  = expiry_r[scan3_idx_r] - scan3_chip_r;
  assign check_renew_diff = renew4_expiry_r - expiry_r[renew4_idx_r];

  // Check the forwarded compares against the expiry in the table
  a_scan_forward :
  assert property (@(posedge i_clk) !i_rst_n || !scan3_valid_r ||
      (gen_r[scan3_idx_r] != scan3_gen_r) || (scan3_late_r == check_scan_diff[CHIP_POS_W-1]));
  a_renew_forward :
  assert property (@(posedge i_clk) !i_rst_n || !renew4_valid_r || !valid_r[renew4_idx_r] ||
      (gen_r[renew4_idx_r] != renew4_gen_r) || (renew4_later_r == (!check_renew_diff[CHIP_POS_W-1] &&
      (check_renew_diff != '0))));

  // Check the scan pipeline only carries valid entries
  // Keep this one out of the proofs, because yosys takes no implication.
`ifndef FORMAL
  a_scan_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan2_valid_r |-> $past(scan1_valid_r));
`endif

  // Check an insert carries a valid entry
  a_insert_valid :
  assert property (@(posedge i_clk) !i_rst_n || !i_insert_valid || i_insert_own.valid);

  // Check a valid entry is replaced only when every entry is valid, and then the head of the
  // queue, and that the queue holds the valid entries and has room for an insert. Keep these
  // out of the proofs, because the queue matches the table only when reached from reset.
`ifndef FORMAL
  logic order_match;

  always_comb begin
    order_match = $countones(order_valid_r) == $countones(valid_r);
    for (int k = 0; k < TOMBSTONES; k++) begin
      if (order_valid_r[k] && !(valid_r[order_idx_r[k]] &&
                                order_carrier_r[k] == carrier_r[order_idx_r[k]])) begin
        order_match = 1'b0;
      end
    end
  end

  a_place_free :
  assert property (@(posedge i_clk) !i_rst_n || !insert || !valid_r[place] ||
      (full && order_valid_r[0] && place == order_idx_r[0]));
  a_order_match :
  assert property (@(posedge i_clk) !i_rst_n || order_match);
  a_order_room :
  assert property (@(posedge i_clk) !i_rst_n || !insert || order_shift[TOMBSTONES-1]);
`endif
`endif

endmodule
