-f rtl/common.f
-f rtl/front.f
-f rtl/search.f
-f rtl/peak.f
-f rtl/verify.f
-f rtl/controller.f
-f rtl/back.f
rtl/nd_rach_top.sv
