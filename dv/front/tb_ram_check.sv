// RAM wrapper checker

module tb_ram_check #(
    parameter int unsigned DEPTH       = 64,
    parameter int unsigned WIDTH       = 24,
    parameter bit          SINGLE_PORT = 1'b1,
    parameter int unsigned SEED        = 1,
    parameter string       MACROS      = ""
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] model [DEPTH];

  if (SINGLE_PORT) begin : g_sp
    nd_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );
  end else begin : g_1r1w
    nd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (clk),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) value[bit_index] = 1'($urandom);
    return value;
  endfunction

  string instance_path;

  // Name the macro scope
  initial instance_path = $sformatf("%m");

  // Fill, then mix reads and writes against the model
  initial begin
    logic             pending;
    logic [WIDTH-1:0] expect_data;
    int               seed;
    done = 1'b0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    addr = '0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    pending = 1'b0;
    wait (start);
    seed = SEED;
    void'($urandom(seed));
    $display("tb_ram_check: %s %0dx%0d", SINGLE_PORT ? "nd_ram_sp" : "nd_ram_1r1w", DEPTH, WIDTH);

    // Fill every row
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(row);
      waddr = ADDR_W'(row);
      wdata = random_data();
      model[row] = wdata;
    end

    // Mix reads and writes, same-row collisions included
    for (int step = 0; step < 4000; step++) begin
      @(negedge clk);
      if (pending && rdata != expect_data) begin
        errors++;
        if (errors < 10)
          $display(
              "tb_ram_check: FAIL %0dx%0d read %h expect %h", DEPTH, WIDTH, rdata, expect_data
          );
      end
      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) != 0;
      re = $urandom_range(0, 3) != 0;
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      waddr = ($urandom_range(0, 3) == 0) ? raddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_data();
      if (SINGLE_PORT) begin
        pending = en && !we;
        expect_data = model[addr];
        if (en && we) model[addr] = wdata;
      end else begin
        pending = re;
        expect_data = model[raddr];
        if (we) model[waddr] = wdata;
      end
    end
    @(negedge clk);
    if (pending && rdata != expect_data) errors++;

`ifdef ND_ASAP7_MACROS
    // Compare the tiling with the expected macro counts
    begin
      string scope;
      string seen;
      int    ram64;
      int    ram256;
      int    file32;
      int    file64;
      int    file128;
      scope = {instance_path, "."};
      ram64 = tb_macro_pkg::count("fakeram7_64x256", scope);
      ram256 = tb_macro_pkg::count("fakeram7_256x256", scope);
      file32 = tb_macro_pkg::count("fakeregfile_32x46", scope);
      file64 = tb_macro_pkg::count("fakeregfile_64x64", scope);
      file128 = tb_macro_pkg::count("fakeregfile_128x64", scope);
      seen = $sformatf(
          "ram64x256:%0d ram256x256:%0d rf32x46:%0d rf64x64:%0d rf128x64:%0d",
          ram64,
          ram256,
          file32,
          file64,
          file128
      );
      $display("tb_ram_check: %0dx%0d macros %s", DEPTH, WIDTH, seen);
      if (seen != MACROS) begin
        errors++;
        $display("tb_ram_check: FAIL %0dx%0d macros %s expect %s", DEPTH, WIDTH, seen, MACROS);
      end
    end
`endif
    en   = 1'b0;
    we   = 1'b0;
    re   = 1'b0;
    done = 1'b1;
  end

endmodule
