rtl/check/bg_miss_tracker_checker.sv
rtl/check/bg_miss_tracker_bind.sv
rtl/check/bg_stlb_checker.sv
rtl/check/bg_stlb_bind.sv
rtl/check/bg_walk_cache_checker.sv
rtl/check/bg_walk_cache_bind.sv
rtl/check/bg_utlb_checker.sv
rtl/check/bg_port_checker.sv
rtl/check/bg_port_bind.sv
rtl/check/bg_ptw_checker.sv
rtl/check/bg_ptw_bind.sv
rtl/check/bg_axi_rd_checker.sv
rtl/check/bg_axi_rd_bind.sv
rtl/check/bg_fence_checker.sv
rtl/check/bg_fence_bind.sv
rtl/check/bg_qchannel_checker.sv
rtl/check/bg_qchannel_bind.sv
rtl/check/bg_activity_checker.sv
rtl/check/bg_activity_bind.sv
rtl/check/bg_cover.sv
rtl/check/bg_cover_bind.sv
rtl/check/bg_bound_checker.sv
rtl/check/bg_bound_bind.sv
