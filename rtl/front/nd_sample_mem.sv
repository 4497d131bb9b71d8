// Sample ring memory

module nd_sample_mem
  import nd_pkg::*;
#(
    parameter int unsigned BANKS = SMEM_BANKS
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  smem_wr_t  i_wr,
    input  smem_req_t i_vreq,
    input  smem_req_t i_sreq,
    input  logic      i_vgnt,
    input  logic      i_sgnt,
    output smem_rd_t  o_rd
);

  localparam int unsigned GLOBAL_W = SMEM_BANK_W + SMEM_ROW_W;

  logic      [   GLOBAL_W-1:0] wr_global;
  logic      [   GLOBAL_W-1:0] vreq_global;
  logic      [   GLOBAL_W-1:0] sreq_global;
  logic      [   GLOBAL_W-1:0] access_global;
  logic                        access_valid;
  logic      [SMEM_BANK_W-1:0] access_bank;
  logic      [ SMEM_ROW_W-1:0] access_row;
  logic      [RING_WORD_W-1:0] bank_rdata    [BANKS];

  // Bank access, one cycle after the ports
  logic      [      BANKS-1:0] bank_en_r;
  logic                        bank_we_r;
  logic      [ SMEM_ROW_W-1:0] bank_row_r;
  logic      [RING_WORD_W-1:0] bank_wdata_r;

  // Read pipeline
  logic                        read_valid_r;
  smem_src_e                   read_src_r;
  logic      [            7:0] read_tag_r;
  logic                        rd_valid_r;
  smem_src_e                   rd_src_r;
  logic      [            7:0] rd_tag_r;
  logic      [      BANKS-1:0] rd_sel_r;
  logic      [RING_WORD_W-1:0] rd_data;
  smem_rd_t                    out_r;

  // Map a carrier's ring word to its global word, c * 518 + word
  function automatic logic [GLOBAL_W-1:0] global_word(logic [CARRIER_W-1:0] carrier,
                                                      logic [REGION_W-1:0] word);
    logic [GLOBAL_W-1:0] base;
    base = (GLOBAL_W'(carrier) << 9) + (GLOBAL_W'(carrier) << 2) + (GLOBAL_W'(carrier) << 1);
    return base + GLOBAL_W'(word);
  endfunction

  // Form all three addresses and pick one in the grant order of nd_smem_arb
  assign wr_global   = global_word(i_wr.carrier, i_wr.word);
  assign vreq_global = global_word(i_vreq.carrier, i_vreq.word);
  assign sreq_global = global_word(i_sreq.carrier, i_sreq.word);

  always_comb begin
    access_valid = i_wr.valid || i_vreq.valid || i_sreq.valid;
    if (i_wr.valid) begin
      access_global = wr_global;
    end else if (i_vreq.valid) begin
      access_global = vreq_global;
    end else begin
      access_global = sreq_global;
    end
    access_bank = access_global[GLOBAL_W-1:SMEM_ROW_W];
    access_row  = access_global[SMEM_ROW_W-1:0];
  end

  // Register the decoded access ahead of the banks. From the ports, the add, the arbiter and the
  // fanout to 33 macros do not fit in the cycle, so the macros read and write a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_en_r <= '0;
      bank_we_r <= 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_en_r[bank] <= access_valid && (access_bank == SMEM_BANK_W'(bank));
      end
      bank_we_r <= i_wr.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_row_r   <= access_row;
    bank_wdata_r <= i_wr.data;
  end

  // Drive the banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    nd_ram_sp #(
        .DEPTH(SMEM_ROWS),
        .WIDTH(RING_WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en_r[bank]),
        .i_we   (bank_we_r),
        .i_addr (bank_row_r),
        .i_wdata(bank_wdata_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Track the granted read up to the bank select. The grants come from nd_smem_arb at the top level,
  // because formed here they would run from input port to output port, a path that the unit's
  // referred input delays and absolute output delays leave about 23 ps for at WC.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      rd_valid_r   <= 1'b0;
    end else begin
      read_valid_r <= i_vgnt || i_sgnt;
      rd_valid_r   <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_src_r <= i_vgnt ? SRC_VERIFY : SRC_SEARCH;
    read_tag_r <= i_vgnt ? i_vreq.tag : i_sreq.tag;
    rd_src_r   <= read_src_r;
    rd_tag_r   <= read_tag_r;
    rd_sel_r   <= bank_en_r;
  end

  // Select the bank read at the last edge. An AND-OR on a registered copy of the one-hot bank
  // enables replaces a mux tree on the bank number, whose select fanout to every data bit left
  // the read data 78 ps late at the output of a unit layout.
  always_comb begin
    rd_data = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      rd_data |= bank_rdata[bank] & {RING_WORD_W{rd_sel_r[bank]}};
    end
  end

  // Register the selected word at the port. Left unregistered, the select crossed the macro die
  // to an absolute output delay and missed it after the global route.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r.valid <= 1'b0;
    end else begin
      out_r.valid <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r.src  <= rd_src_r;
    out_r.tag  <= rd_tag_r;
    out_r.data <= rd_data;
  end

  assign o_rd = out_r;

`ifndef SYNTHESIS
  // Check the input grants against the access order
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_vgnt && i_sgnt));
  a_vgnt_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vgnt |-> i_vreq.valid && !i_wr.valid);
  a_sgnt_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sgnt |-> i_sreq.valid && !i_wr.valid && !i_vreq.valid);
  a_vgnt_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vreq.valid && !i_wr.valid |-> i_vgnt);
  a_sgnt_given :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sreq.valid && !i_wr.valid && !i_vreq.valid |-> i_sgnt);

  // Check addresses stay inside the region
  a_wr_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr.valid |-> i_wr.word < REGION_W'(REGION_WORDS));
  a_vreq_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vreq.valid |-> i_vreq.word < REGION_W'(REGION_WORDS));
  a_sreq_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sreq.valid |-> i_sreq.word < REGION_W'(REGION_WORDS));

  // Check that at most one bank is accessed
  a_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_en_r));

  // Check read data three cycles after a grant, from exactly one bank
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_vgnt || i_sgnt) |-> ##3 o_rd.valid);
  a_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> $onehot(rd_sel_r));
`endif

endmodule
