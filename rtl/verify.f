rtl/verify/nd_verify_pkg.sv
rtl/verify/nd_vlane_pkg.sv
rtl/verify/nd_vdispatch.sv
rtl/verify/nd_vpin.sv
rtl/verify/nd_vfetch.sv
rtl/verify/nd_vlane.sv
rtl/verify/nd_vsegend.sv
rtl/verify/nd_verify.sv
