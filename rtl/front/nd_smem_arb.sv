// Sample memory arbiter

module nd_smem_arb (
    input  logic i_wr_valid,
    input  logic i_vreq_valid,
    input  logic i_sreq_valid,
    output logic o_vgnt,
    output logic o_sgnt
);

  // Grant write, then verify, then search
  assign o_vgnt = i_vreq_valid && !i_wr_valid;
  assign o_sgnt = i_sreq_valid && !i_wr_valid && !i_vreq_valid;

`ifndef SYNTHESIS
  // Check grants after the inputs settle
  always_comb begin
    a_one_grant : assert final (!(o_vgnt && o_sgnt));
    a_vgnt_order : assert final (!o_vgnt || (i_vreq_valid && !i_wr_valid));
    a_sgnt_order : assert final (!o_sgnt || (i_sreq_valid && !i_wr_valid && !i_vreq_valid));
    a_read_served :
    assert final (i_wr_valid || !(i_vreq_valid || i_sreq_valid) || o_vgnt || o_sgnt);
  end
`endif

endmodule
