// Two-port RAM wrapper

module nd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned BANK_SHIFT = 7;
  localparam int unsigned BANK_ROWS = 1 << BANK_SHIFT;
  localparam int unsigned BANKS = (DEPTH + BANK_ROWS - 1) / BANK_ROWS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned WIDE_ADDR_W = BANK_SHIFT + BANK_W;

  // Pick the smallest register file that holds the rows
  function automatic int unsigned macro_depth(int unsigned rows);
    return (rows <= 32) ? 32 : (rows <= 64) ? 64 : 128;
  endfunction

  function automatic int unsigned macro_width(int unsigned rows);
    return (macro_depth(rows) == 32) ? 46 : 64;
  endfunction

  // Map arrays of 4,096 bits or more onto ASAP7 register files. An array of exactly 4,096 bits
  // would pass the flow as flops, but at several times the area of its register files.
`ifdef ND_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
    // The upper bits of a short bank address are never used
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_ADDR_W-1:0] raddr_wide;
    logic [WIDE_ADDR_W-1:0] waddr_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [      WIDTH-1:0] bank_rdata [BANKS];

    assign raddr_wide = WIDE_ADDR_W'(i_raddr);
    assign waddr_wide = WIDE_ADDR_W'(i_waddr);

    // Bank the rows by 128, then tile each bank's width
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      localparam int unsigned ROWS = (bank == BANKS - 1) ? DEPTH - bank * BANK_ROWS : BANK_ROWS;
      localparam int unsigned MACRO_DEPTH = macro_depth(ROWS);
      localparam int unsigned MACRO_W = macro_width(ROWS);
      localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

      logic                     bank_re;
      logic                     bank_we;
      logic [ MACRO_ADDR_W-1:0] macro_raddr;
      logic [ MACRO_ADDR_W-1:0] macro_waddr;
      logic [TILES*MACRO_W-1:0] wdata_wide;
      // The padding bits of the last tile are never read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [TILES*MACRO_W-1:0] rdata_wide;
      /* verilator lint_on UNUSEDSIGNAL */

      // Decode the bank
      if (BANKS > 1) begin : g_select
        assign bank_re = i_re && (raddr_wide[BANK_SHIFT+:BANK_W] == BANK_W'(bank));
        assign bank_we = i_we && (waddr_wide[BANK_SHIFT+:BANK_W] == BANK_W'(bank));
      end else begin : g_whole
        assign bank_re = i_re;
        assign bank_we = i_we;
      end

      assign macro_raddr = raddr_wide[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr_wide[MACRO_ADDR_W-1:0];
      assign wdata_wide = (TILES * MACRO_W)'(i_wdata);
      assign bank_rdata[bank] = rdata_wide[WIDTH-1:0];

      for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
        if (MACRO_DEPTH == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
              .wen_in   (bank_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
              .wen_in   (bank_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (bank_re),
              .raddr_in (macro_raddr),
              .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
              .wen_in   (bank_we),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
              .wmask_in ({MACRO_W{1'b1}})
          );
        end
      end
    end

    // Select the bank of the last read
    if (BANKS > 1) begin : g_read_mux
      logic [BANK_W-1:0] read_bank_r;

      // Hold the bank with the data, because an idle bank keeps its output
      always_ff @(posedge i_clk) begin
        if (i_re) begin
          read_bank_r <= raddr_wide[BANK_SHIFT+:BANK_W];
        end
      end

      assign o_rdata = bank_rdata[read_bank_r];
    end else begin : g_read_one
      assign o_rdata = bank_rdata[0];
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read the old row on a same-address write
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    // Write one row
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Check parameters
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "nd_ram_1r1w: DEPTH must be at least 2");
  end

  // Check address range
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH));
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH));

  // Check control known
  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown(i_re) && !$isunknown(i_we));
`endif

endmodule
