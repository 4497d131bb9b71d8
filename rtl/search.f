rtl/search/nd_search_pkg.sv
rtl/search/nd_search_lane.sv
rtl/search/nd_search_feed.sv
rtl/search/nd_search.sv
rtl/search/nd_fht.sv
rtl/search/nd_dpdi.sv
rtl/search/nd_fht_dpdi.sv
rtl/search/nd_sched_sweep.sv
rtl/search/nd_sched_drops.sv
rtl/search/nd_sched_search.sv
rtl/search/nd_scheduler.sv
