// Vectoring CORDIC section

module nd_cordic #(
    parameter bit PRE_ROTATE = 1'b1,
    parameter int unsigned FIRST_ITER = 0,
    parameter int unsigned LAST_ITER = 6,
    parameter int unsigned DATA_W = 36,
    parameter int unsigned PHI_W = 17
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_load,
    input  logic signed [DATA_W-1:0] i_x,
    input  logic signed [DATA_W-1:0] i_y,
    input  logic signed [ PHI_W-1:0] i_phi,
    output logic                     o_done,
    output logic signed [DATA_W-1:0] o_x,
    output logic signed [DATA_W-1:0] o_y,
    output logic signed [ PHI_W-1:0] o_phi
);

  localparam int unsigned ITER_W = 4;
  localparam logic [ITER_W-1:0] FIRST = ITER_W'(FIRST_ITER);
  localparam logic [ITER_W-1:0] LAST = ITER_W'(LAST_ITER);
  localparam logic signed [PHI_W-1:0] HALF_TURN = PHI_W'(32768);

  typedef struct packed {
    logic signed [DATA_W-1:0] x;
    logic signed [DATA_W-1:0] y;
    logic signed [PHI_W-1:0]  phi;
  } vector_t;

  vector_t vector_r;
  vector_t loaded;
  logic [ITER_W-1:0] iter_r;
  logic done_r;

  // Arctangent of 2^-i in units of pi/32768
  function automatic logic signed [PHI_W-1:0] atan(logic [ITER_W-1:0] i);
    unique case (i)
      4'd0: return PHI_W'(8192);
      4'd1: return PHI_W'(4836);
      4'd2: return PHI_W'(2555);
      4'd3: return PHI_W'(1297);
      4'd4: return PHI_W'(651);
      4'd5: return PHI_W'(326);
      4'd6: return PHI_W'(163);
      4'd7: return PHI_W'(81);
      4'd8: return PHI_W'(41);
      4'd9: return PHI_W'(20);
      4'd10: return PHI_W'(10);
      4'd11: return PHI_W'(5);
      4'd12: return PHI_W'(3);
      4'd13: return PHI_W'(1);
      4'd14: return PHI_W'(1);
      default: return '0;
    endcase
  endfunction

  // Rotate toward the x axis by atan(2^-i)
  function automatic vector_t iterate(vector_t v, logic [ITER_W-1:0] i);
    vector_t result;
    if (v.y >= 0) begin
      result.x   = v.x + (v.y >>> i);
      result.y   = v.y - (v.x >>> i);
      result.phi = v.phi + atan(i);
    end else begin
      result.x   = v.x - (v.y >>> i);
      result.y   = v.y + (v.x >>> i);
      result.phi = v.phi - atan(i);
    end
    return result;
  endfunction

  // Fold the left half plane onto the right
  function automatic vector_t pre_rotate(logic signed [DATA_W-1:0] x, logic signed [DATA_W-1:0] y);
    vector_t result;
    if (x < 0) begin
      result.x   = -x;
      result.y   = -y;
      result.phi = (y >= 0) ? HALF_TURN : -HALF_TURN;
    end else begin
      result.x   = x;
      result.y   = y;
      result.phi = '0;
    end
    return result;
  endfunction

  // Take the input through the first step
  always_comb begin
    vector_t input_vector;
    input_vector.x   = i_x;
    input_vector.y   = i_y;
    input_vector.phi = i_phi;
    if (PRE_ROTATE) begin
      loaded = pre_rotate(i_x, i_y);
    end else begin
      loaded = iterate(input_vector, FIRST);
    end
  end

  // Run one iteration a cycle until the last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b1;
      iter_r <= '0;
    end else if (i_load) begin
      done_r <= 1'b0;
      iter_r <= PRE_ROTATE ? FIRST : FIRST + 1'b1;
    end else if (!done_r) begin
      done_r <= (iter_r == LAST);
      iter_r <= iter_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      vector_r <= loaded;
    end else if (!done_r) begin
      vector_r <= iterate(vector_r, iter_r);
    end
  end

  assign o_done = done_r;
  assign o_x = vector_r.x;
  assign o_y = vector_r.y;
  assign o_phi = vector_r.phi;

`ifndef SYNTHESIS
  // Check the iteration range
  a_iter_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !done_r |-> iter_r <= LAST);
`endif

endmodule
