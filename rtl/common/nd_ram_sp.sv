// Single-port RAM wrapper

module nd_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned SHORT_ROWS = 64;
  localparam int unsigned BANK_SHIFT = 8;
  localparam int unsigned BANK_ROWS = 1 << BANK_SHIFT;
  localparam int unsigned BANKS = (DEPTH + BANK_ROWS - 1) / BANK_ROWS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned WIDE_ADDR_W = BANK_SHIFT + BANK_W;

  // Map arrays of 4,096 bits or more onto ASAP7 macros
`ifdef ND_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
    // The upper bits of a short bank address are never used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_ADDR_W-1:0] addr_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      WIDTH-1:0] bank_rdata[BANKS];

    assign addr_wide = WIDE_ADDR_W'(i_addr);

    // Bank the rows by 256, then tile the width. A bank of at most 64 rows goes to 64-bit
    // register files used as one port, at about 60 % of the area of the 64-row SRAM.
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int unsigned ROWS = (bank == BANKS - 1) ? DEPTH - bank * BANK_ROWS : BANK_ROWS;
      localparam int unsigned MACRO_DEPTH = (ROWS <= SHORT_ROWS) ? SHORT_ROWS : BANK_ROWS;
      localparam int unsigned MACRO_W = (MACRO_DEPTH == SHORT_ROWS) ? 64 : 256;
      localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

      logic                     bank_en;
      logic [ MACRO_ADDR_W-1:0] macro_addr;
      logic [TILES*MACRO_W-1:0] wdata_wide;
      // The padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [TILES*MACRO_W-1:0] rdata_wide;
      /* verilator lint_on UNUSEDSIGNAL */

      // Decode the bank
      if (BANKS > 1) begin : g_select
        assign bank_en = i_en && (addr_wide[BANK_SHIFT+:BANK_W] == BANK_W'(bank));
      end else begin : g_whole
        assign bank_en = i_en;
      end

      assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];
      assign wdata_wide = (TILES * MACRO_W)'(i_wdata);
      assign bank_rdata[bank] = rdata_wide[WIDTH-1:0];

      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        if (MACRO_DEPTH == SHORT_ROWS) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_en && !i_we),
              .raddr_in (macro_addr),
              .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
              .wen_in   (bank_en && i_we),
              .waddr_in (macro_addr),
              .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (bank_en),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .rd_out (rdata_wide[tile*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    // Select the bank of the last read
    if (BANKS > 1) begin : g_read_mux
      logic [BANK_W-1:0] read_bank_r;

      // Hold the bank with the data, because an idle or written macro keeps its output
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_bank_r <= addr_wide[BANK_SHIFT+:BANK_W];
        end
      end

      assign o_rdata = bank_rdata[read_bank_r];
    end else begin : g_read_one
      assign o_rdata = bank_rdata[0];
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write or read one row
    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Check parameters
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "nd_ram_sp: DEPTH must be at least 2");
  end

  // Check address range
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));

  // Check control known
  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown(i_en) && (!i_en || !$isunknown(i_we)));
`endif

endmodule
