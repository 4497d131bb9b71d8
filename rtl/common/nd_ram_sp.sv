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

  localparam int unsigned MACRO_W = 256;
  localparam int unsigned TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  // Map arrays over 4,096 bits and up to 256 rows onto ASAP7 macros; others stay behavioural
`ifdef ND_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (DEPTH <= 256);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    logic [TILES*MACRO_W-1:0] wdata_wide;
    // The padding bits of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TILES*MACRO_W-1:0] rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ MACRO_ADDR_W-1:0] macro_addr;

    assign wdata_wide = (TILES * MACRO_W)'(i_wdata);
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign o_rdata = rdata_wide[WIDTH-1:0];

    // Tile the width in 256-bit macros
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (MACRO_DEPTH == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[tile*MACRO_W+:MACRO_W]),
            .rd_out (rdata_wide[tile*MACRO_W+:MACRO_W])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en),
            .we_in  (i_we),
            .addr_in(macro_addr),
            .wd_in  (wdata_wide[tile*MACRO_W+:MACRO_W]),
            .rd_out (rdata_wide[tile*MACRO_W+:MACRO_W])
        );
      end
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
