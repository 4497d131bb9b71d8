// Segment-start table

module nd_codegen
  import nd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [LFSR_W-1:0] i_gold_code,
    input  logic                     i_build,
    output logic                     o_table_ready,
    output code_state_t              o_table      [SEG_TABLE_DEPTH]
);

  localparam int unsigned STEP_W = $clog2(TABLE_STRIDE);

  typedef enum logic {
    BUILD_IDLE = 1'b0,
    BUILD_RUN  = 1'b1
  } build_state_e;

  build_state_e                   build_state_r;
  logic                           ready_r;
  logic         [SEG_TABLE_W-1:0] entry_r;
  logic         [     STEP_W-1:0] step_r;
  code_state_t                    code_r;
  code_state_t                    code_next;
  code_state_t                    table_r       [SEG_TABLE_DEPTH];
  logic                           entry_done;
  logic                           table_done;

  assign code_next  = code_step(code_r);
  assign entry_done = (step_r == {STEP_W{1'b1}});
  assign table_done = entry_done && (entry_r == SEG_TABLE_W'(SEG_TABLE_DEPTH - 2));

  // Sequence the build
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_state_r <= BUILD_IDLE;
      ready_r <= 1'b0;
      entry_r <= '0;
      step_r <= '0;
    end else if (i_build) begin
      build_state_r <= BUILD_RUN;
      ready_r <= 1'b0;
      entry_r <= '0;
      step_r <= '0;
    end else if (build_state_r == BUILD_RUN) begin
      step_r <= step_r + 1'b1;
      if (entry_done) begin
        entry_r <= entry_r + 1'b1;
      end
      if (table_done) begin
        build_state_r <= BUILD_IDLE;
        ready_r <= 1'b1;
      end
    end
  end

  // Step the registers and store every 128th state
  always_ff @(posedge i_clk) begin
    if (i_build) begin
      code_r.gold_a <= GOLD_A_INIT;
      code_r.gold_b <= i_gold_code;
      code_r.cover_state <= COVER_INIT;
      table_r[0].gold_a <= GOLD_A_INIT;
      table_r[0].gold_b <= i_gold_code;
      table_r[0].cover_state <= COVER_INIT;
    end else if (build_state_r == BUILD_RUN) begin
      code_r <= code_next;
      if (entry_done) begin
        table_r[entry_r+1'b1] <= code_next;
      end
    end
  end

  assign o_table_ready = ready_r;
  assign o_table = table_r;

`ifndef SYNTHESIS
  // Check the build length
  a_build_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_table_ready
  ) |-> $past(
      table_done
  ) && !$past(
      i_build
  ));

  // Check the table is never ready while building
  a_ready_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_table_ready |-> build_state_r == BUILD_IDLE);
`endif

endmodule
