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

  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_W = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;

  // Map arrays over 4,096 bits and up to 128 rows onto ASAP7 register files
`ifdef ND_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (DEPTH <= 128);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    logic [TILES*MACRO_W-1:0] wdata_wide;
    // The padding bits of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILES*MACRO_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ MACRO_ADDR_W-1:0] macro_raddr;
    logic [ MACRO_ADDR_W-1:0] macro_waddr;

    assign wdata_wide = (TILES * MACRO_W)'(i_wdata);
    assign macro_raddr = MACRO_ADDR_W'(i_raddr);
    assign macro_waddr = MACRO_ADDR_W'(i_waddr);
    assign o_rdata = rdata_wide[WIDTH-1:0];

    // Tile the width in register-file macros
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (MACRO_DEPTH == 32) begin : g_32
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
            .wen_in   (i_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else if (MACRO_DEPTH == 64) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
            .wen_in   (i_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_re),
            .raddr_in (macro_raddr),
            .rdata_out(rdata_wide[tile*MACRO_W+:MACRO_W]),
            .wen_in   (i_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_wide[tile*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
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
