rtl/controller/nd_controller_pkg.sv
rtl/controller/nd_ctrl_timeout.sv
rtl/controller/nd_ctrl_tombs.sv
rtl/controller/nd_ctrl_displace.sv
rtl/controller/nd_ctrl_alloc.sv
rtl/controller/nd_ctrl_word.sv
rtl/controller/nd_ctrl_live.sv
rtl/controller/nd_controller.sv
