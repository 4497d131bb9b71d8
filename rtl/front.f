rtl/front/nd_ingress.sv
rtl/front/nd_smem_arb.sv
rtl/front/nd_sample_mem.sv
rtl/front/nd_code_block.sv
rtl/front/nd_codegen.sv
