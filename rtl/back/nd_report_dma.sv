// Report DMA

module nd_report_dma
  import nd_pkg::*;
  import nd_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reports from the estimator
    input  logic [REPORT_W-1:0] i_report,
    input  logic                i_report_valid,
    output logic                o_report_ready,

    // AXI4 write address
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [           7:0] o_m_axi_awlen,
    output logic [           2:0] o_m_axi_awsize,
    output logic [           1:0] o_m_axi_awburst,
    output logic [           3:0] o_m_axi_awcache,
    output logic [           2:0] o_m_axi_awprot,
    output logic                  o_m_axi_awlock,

    // AXI4 write data
    output logic                    o_m_axi_wvalid,
    input  logic                    i_m_axi_wready,
    output logic [  AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_m_axi_wstrb,
    output logic                    o_m_axi_wlast,

    // AXI4 write response
    input  logic                i_m_axi_bvalid,
    output logic                o_m_axi_bready,
    input  logic [AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [         1:0] i_m_axi_bresp,

    // Registers
    // verilator lint_off UNUSEDSIGNAL
    // Only the ring and coalescing fields of the global configuration are used here. nd_regs
    // writes these four fields a cycle before the APB write completes, so each one holds the
    // value that the register takes at the next edge.
    input  global_cfg_t i_glb,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_axi_err_clear,
    output dma_status_t o_status
);

  localparam int unsigned DEPTH = 32;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned HALF_W = REPORT_W / 2;
  localparam int unsigned OUT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned SLOT_SHIFT = $clog2(REPORT_BYTES);
  localparam logic [OUT_W-1:0] MAX_OUT = OUT_W'(AXI_MAX_OUTSTANDING);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [7:0] BURST_LEN = 8'd1;
  localparam logic [2:0] BURST_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0010;

  // Queue pointers, one wrap bit above the index
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] aw_ptr_r;
  logic [PTR_W-1:0] w_ptr_r;
  logic w_beat_r;
  logic [DEPTH-1:0] dropped_r;

  // Address channel
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [SLOT_W-1:0] aw_slot_r;
  logic [SLOT_W-1:0] aw_next_slot;
  logic [OUT_W-1:0] outstanding_r;

  // Data channel
  logic wvalid_r;
  logic wlast_r;
  logic [HALF_W-1:0] rdata_low;
  logic [HALF_W-1:0] rdata_high;

  // Responses and the host ring
  logic bready_r;
  logic [OUT_W-1:0] okays_r;
  logic [SLOT_W-1:0] ring_wr_r;
  logic [31:0] reports_r;
  logic halted_r;
  logic clear_seen_r;
  logic error_r;
  logic drop_r;
  logic [SLOT_W-1:0] ring_wr_nxt;

  // Ring and coalescing registers as software sees them
  logic [SLOT_W-1:0] ring_size_r;
  logic [SLOT_W-1:0] ring_rd_r;
  logic [SLOT_W-1:0] coal_count_r;
  logic [31:0] coal_timer_r;
  logic ring_rd_moved_r;

  // Coalescing state
  logic [SLOT_W-1:0] unread_r;
  logic [31:0] timer_r;

  // Queue state
  logic queue_full;
  logic push;
  logic decide;
  logic decide_drop;
  logic skip_aw;
  logic aw_fire;
  logic w_fire;
  logic w_read;
  logic w_skip;
  logic b_fire;
  logic b_okay;
  logic retire_skip;
  logic retire_okay;
  logic resume;
  logic [INDEX_W-1:0] aw_index;
  logic [INDEX_W-1:0] w_index;
  logic [INDEX_W-1:0] head_index;
  logic [INDEX_W-1:0] tail_index;

  // Next slot with wrap at the ring size
  function automatic logic [SLOT_W-1:0] slot_after(logic [SLOT_W-1:0] slot,
                                                   logic [SLOT_W-1:0] size);
    logic [SLOT_W-1:0] next;
    next = slot + 1'b1;
    return (next >= size) ? '0 : next;
  endfunction

  assign aw_index = aw_ptr_r[INDEX_W-1:0];
  assign w_index = w_ptr_r[INDEX_W-1:0];
  assign head_index = head_r[INDEX_W-1:0];
  assign tail_index = tail_r[INDEX_W-1:0];

  // Accept reports while the queue has room
  assign queue_full = (tail_r == {~head_r[INDEX_W], head_r[INDEX_W-1:0]});
  assign o_report_ready = bready_r && !queue_full;
  assign push = i_report_valid && o_report_ready;

  nd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HALF_W)
  ) u_low (
      .i_clk  (i_clk),
      .i_re   (w_read && !w_beat_r),
      .i_raddr(w_index),
      .o_rdata(rdata_low),
      .i_we   (push),
      .i_waddr(tail_index),
      .i_wdata(i_report[HALF_W-1:0])
  );

  nd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(HALF_W)
  ) u_high (
      .i_clk  (i_clk),
      .i_re   (w_read && w_beat_r),
      .i_raddr(w_index),
      .o_rdata(rdata_high),
      .i_we   (push),
      .i_waddr(tail_index),
      .i_wdata(i_report[REPORT_W-1:HALF_W])
  );

  // Decide the next report, drop it on a full ring or present its address
  assign skip_aw = (aw_ptr_r != tail_r) && !awvalid_r && !halted_r && dropped_r[aw_index];
  assign decide = (aw_ptr_r != tail_r) && !awvalid_r && !halted_r && !dropped_r[aw_index] &&
      i_glb.dma_enable && (outstanding_r < MAX_OUT);
  assign aw_next_slot = slot_after(aw_slot_r, ring_size_r);
  assign decide_drop = decide && (aw_next_slot == ring_rd_r);
  assign aw_fire = awvalid_r && i_m_axi_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      aw_ptr_r  <= '0;
      aw_slot_r <= '0;
    end else if (resume) begin
      aw_ptr_r  <= head_r;
      aw_slot_r <= ring_wr_r;
    end else begin
      if (aw_fire) begin
        awvalid_r <= 1'b0;
      end
      if (skip_aw || decide) begin
        aw_ptr_r <= aw_ptr_r + 1'b1;
      end
      if (decide && !decide_drop) begin
        awvalid_r <= 1'b1;
        aw_slot_r <= aw_next_slot;
      end
    end
  end

  // Form the slot address, the only wide add of the decision
  always_ff @(posedge i_clk) begin
    if (decide && !decide_drop) begin
      awaddr_r <= i_glb.ring_base + (AXI_ADDR_W'(aw_slot_r) << SLOT_SHIFT);
    end
  end

  // Mark dropped reports and clear the mark of a new one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      if (push) begin
        dropped_r[tail_index] <= 1'b0;
      end
      if (decide_drop) begin
        dropped_r[aw_index] <= 1'b1;
      end
    end
  end

  // Fetch data beats of decided reports, the RAM output holds the beat until it is taken
  assign w_skip = (w_ptr_r != aw_ptr_r) && dropped_r[w_index] && !w_beat_r;
  assign w_read = (w_ptr_r != aw_ptr_r) && !dropped_r[w_index] && !resume &&
      (!wvalid_r || i_m_axi_wready);
  assign w_fire = wvalid_r && i_m_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ptr_r  <= '0;
      w_beat_r <= 1'b0;
      wvalid_r <= 1'b0;
      wlast_r  <= 1'b0;
    end else if (resume) begin
      w_ptr_r  <= head_r;
      w_beat_r <= 1'b0;
    end else begin
      if (w_read) begin
        wvalid_r <= 1'b1;
        wlast_r  <= w_beat_r;
        w_beat_r <= !w_beat_r;
        if (w_beat_r) begin
          w_ptr_r <= w_ptr_r + 1'b1;
        end
      end else begin
        if (w_fire) begin
          wvalid_r <= 1'b0;
        end
        if (w_skip) begin
          w_ptr_r <= w_ptr_r + 1'b1;
        end
      end
    end
  end

  // Collect responses, halt on the first error
  // A response with nothing outstanding is taken and ignored, because it
  // can only answer a burst issued before a reset of this block.
  assign b_fire = i_m_axi_bvalid && i_rst_n && (outstanding_r != '0);
  assign b_okay = b_fire && (i_m_axi_bresp == RESP_OKAY) && !halted_r;

  // Resume from the failed report once every burst has been answered
  assign resume = halted_r && clear_seen_r && (outstanding_r == '0) && !awvalid_r &&
      !wvalid_r && (w_ptr_r == aw_ptr_r) && (okays_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
      outstanding_r <= '0;
      halted_r <= 1'b0;
      clear_seen_r <= 1'b0;
      error_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(b_fire);
      error_r <= b_fire && (i_m_axi_bresp != RESP_OKAY) && !halted_r;
      if (resume) begin
        halted_r <= 1'b0;
        clear_seen_r <= 1'b0;
      end else if (b_fire && (i_m_axi_bresp != RESP_OKAY) && !halted_r) begin
        halted_r <= 1'b1;
        clear_seen_r <= 1'b0;
      end else if (halted_r && i_axi_err_clear) begin
        clear_seen_r <= 1'b1;
      end
    end
  end

  // Retire in order, skip dropped reports and advance RING_WR on each OKAY
  assign retire_skip = (head_r != w_ptr_r) && dropped_r[head_index];
  assign retire_okay = !retire_skip && (okays_r != '0);
  assign ring_wr_nxt = retire_okay ? slot_after(ring_wr_r, ring_size_r) : ring_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      okays_r <= '0;
      ring_wr_r <= '0;
      reports_r <= '0;
      drop_r <= 1'b0;
    end else begin
      if (push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (retire_skip || retire_okay) begin
        head_r <= head_r + 1'b1;
      end
      okays_r   <= okays_r + OUT_W'(b_okay) - OUT_W'(retire_okay);
      ring_wr_r <= ring_wr_nxt;
      if (retire_okay) begin
        reports_r <= reports_r + 1'b1;
      end
      drop_r <= decide_drop;
    end
  end

  // Follow the ring and coalescing registers a cycle behind nd_regs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_size_r <= RING_SIZE_RESET;
      ring_rd_r <= '0;
      coal_count_r <= COAL_COUNT_RESET;
      coal_timer_r <= '0;
      ring_rd_moved_r <= 1'b0;
    end else begin
      ring_size_r <= i_glb.ring_size;
      ring_rd_r <= i_glb.ring_rd;
      coal_count_r <= i_glb.coal_count;
      coal_timer_r <= i_glb.coal_timer;
      ring_rd_moved_r <= (i_glb.ring_rd != ring_rd_r);
    end
  end

  // Count the unread reports from the next pointers, so that the threshold compare starts
  // from flops and COUNT still follows RING_WR and RING_RD in the same cycle.
  always_ff @(posedge i_clk) begin
    logic [SLOT_W-1:0] unread;
    unread = ring_wr_nxt - i_glb.ring_rd;
    if (!i_rst_n) begin
      unread_r <= '0;
    end else if (ring_wr_nxt >= i_glb.ring_rd) begin
      unread_r <= unread;
    end else begin
      unread_r <= unread + i_glb.ring_size;
    end
  end

  // Run the coalescing timer while reports are unread
  logic [32:0] timer_inc;
  assign timer_inc = {1'b0, timer_r} + 33'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
    end else if (ring_wr_r == ring_rd_r || ring_rd_moved_r) begin
      timer_r <= '0;
    end else if (!timer_inc[32]) begin
      timer_r <= timer_inc[31:0];
    end
  end

  // Report the levels and events to the registers
  always_comb begin
    o_status.wr_index = ring_wr_r;
    o_status.halted = halted_r;
    o_status.busy = awvalid_r || wvalid_r || (outstanding_r != '0) || (okays_r != '0);
    o_status.error = error_r;
    o_status.irq_count = (coal_count_r != '0) && (unread_r >= coal_count_r);
    o_status.irq_timer = (coal_timer_r != '0) && (timer_r >= coal_timer_r);
    o_status.drop = drop_r;
    o_status.reports = reports_r;
  end

  // Drive the fixed burst fields
  assign o_m_axi_awvalid = awvalid_r && i_rst_n;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = awaddr_r;
  assign o_m_axi_awlen = BURST_LEN;
  assign o_m_axi_awsize = BURST_SIZE;
  assign o_m_axi_awburst = BURST_INCR;
  assign o_m_axi_awcache = CACHE_MODIFIABLE;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awlock = 1'b0;
  assign o_m_axi_wvalid = wvalid_r && i_rst_n;
  assign o_m_axi_wdata = wlast_r ? rdata_high : rdata_low;
  assign o_m_axi_wstrb = '1;
  assign o_m_axi_wlast = wlast_r;
  assign o_m_axi_bready = i_rst_n;

  // Responses all come back on ID 0
  logic unused_bid;
  assign unused_bid = ^i_m_axi_bid;

`ifndef SYNTHESIS
  // Check the AXI handshakes
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      o_m_axi_awaddr
  ));
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_axi_wvalid && !i_m_axi_wready |=>
      o_m_axi_wvalid && $stable(
      o_m_axi_wdata
  ) && $stable(
      o_m_axi_wlast
  ));
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= MAX_OUT);
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_m_axi_awvalid && !o_m_axi_wvalid && !o_m_axi_bready);
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(tail_r - aw_ptr_r) <= PTR_W'(tail_r - head_r) &&
      PTR_W'(aw_ptr_r - w_ptr_r) <= PTR_W'(aw_ptr_r - head_r));
  a_okays_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) okays_r <= MAX_OUT);

  // Check the unread count against the pointers
  a_unread_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unread_r == ((ring_wr_r >= ring_rd_r) ? ring_wr_r - ring_rd_r :
                   ring_wr_r - ring_rd_r + ring_size_r));
`endif

endmodule
