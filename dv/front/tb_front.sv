// Front-end testbench top

module tb_front;

  tb_common u_common ();

  tb_codegen u_codegen ();

  tb_smem u_smem ();

  tb_ingress u_ingress ();

  tb_chain u_chain ();

endmodule
