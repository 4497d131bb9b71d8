// Weakest live context

module nd_ctrl_displace
  import nd_pkg::*;
#(
    parameter  int unsigned CONTEXTS = NUM_CTX,
    localparam int unsigned CTX_BITS = $clog2(CONTEXTS)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_start,
    input  logic [CONTEXTS-1:0] i_live,
    input  logic [  STAT_W-1:0] i_level [CONTEXTS],
    input  logic [  STAT_W-1:0] i_limit,
    output logic                o_done,
    output logic                o_found,
    output logic [CTX_BITS-1:0] o_victim
);

  // Scan state
  logic                run_r;
  logic [CTX_BITS-1:0] scan_r;
  logic                read_valid_r;
  logic                read_last_r;
  logic                read_live_r;
  logic [CTX_BITS-1:0] read_idx_r;
  logic [  STAT_W-1:0] read_level_r;
  logic                best_valid_r;
  logic [CTX_BITS-1:0] best_idx_r;
  logic [  STAT_W-1:0] best_level_r;
  logic                final_r;

  // Read one context a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r        <= 1'b0;
      scan_r       <= '0;
      read_valid_r <= 1'b0;
      read_last_r  <= 1'b0;
    end else if (i_start) begin
      run_r        <= 1'b1;
      scan_r       <= '0;
      read_valid_r <= 1'b0;
      read_last_r  <= 1'b0;
    end else begin
      read_valid_r <= run_r;
      read_last_r  <= run_r && 32'(scan_r) == CONTEXTS - 1;
      if (run_r) begin
        scan_r <= scan_r + 1'b1;
        if (32'(scan_r) == CONTEXTS - 1) run_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_idx_r   <= scan_r;
    read_live_r  <= i_live[scan_r];
    read_level_r <= i_level[scan_r];
  end

  // Keep the lowest level, the lower context on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      best_valid_r <= 1'b0;
      final_r      <= 1'b0;
    end else begin
      final_r <= read_valid_r && read_last_r;
      if (read_valid_r && read_live_r && (!best_valid_r || read_level_r < best_level_r)) begin
        best_valid_r <= 1'b1;
        best_idx_r   <= read_idx_r;
        best_level_r <= read_level_r;
      end
    end
  end

  // Compare the weakest with the limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      o_done  <= 1'b0;
      o_found <= 1'b0;
    end else begin
      o_done  <= final_r;
      o_found <= final_r && best_valid_r && best_level_r < i_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    o_victim <= best_idx_r;
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  // A victim is found only at the end of a scan
  a_victim_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_found |-> o_done);
`endif
`endif

endmodule
