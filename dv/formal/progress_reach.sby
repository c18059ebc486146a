[options]
mode cover
depth 32

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_top_formal -G COVER_REACH=1 -G SINGLE_RESET=1 bg_pkg.sv bg_slot_if.sv bg_lookup_if.sv bg_wc_probe_if.sv bg_walk_if.sv bg_install_if.sv bg_inval_if.sv bg_axi_rd_if.sv bg_sync.sv bg_clock_gate_formal.sv bg_rr_arbiter.sv bg_plru_logic.sv bg_utlb.sv bg_port.sv bg_miss_tracker.sv bg_sram_sp.sv bg_stlb.sv bg_walk_cache.sv bg_ptw.sv bg_axi_rd.sv bg_fence.sv bg_qchannel.sv bg_tlb_top.sv bg_miss_tracker_checker.sv bg_miss_tracker_bind.sv bg_walk_cache_checker.sv bg_walk_cache_bind.sv bg_ptw_checker.sv bg_ptw_bind.sv bg_axi_rd_checker.sv bg_axi_rd_bind.sv bg_fence_checker.sv bg_fence_bind.sv bg_top_formal.sv
prep -top bg_top_formal

[files]
rtl/bg_pkg.sv
rtl/bg_slot_if.sv
rtl/bg_lookup_if.sv
rtl/bg_wc_probe_if.sv
rtl/bg_walk_if.sv
rtl/bg_install_if.sv
rtl/bg_inval_if.sv
rtl/bg_axi_rd_if.sv
rtl/bg_sync.sv
dv/formal/bg_clock_gate_formal.sv
rtl/bg_rr_arbiter.sv
rtl/bg_plru_logic.sv
rtl/bg_utlb.sv
rtl/bg_port.sv
rtl/bg_miss_tracker.sv
rtl/bg_sram_sp.sv
rtl/bg_stlb.sv
rtl/bg_walk_cache.sv
rtl/bg_ptw.sv
rtl/bg_axi_rd.sv
rtl/bg_fence.sv
rtl/bg_qchannel.sv
rtl/bg_tlb_top.sv
rtl/check/bg_miss_tracker_checker.sv
rtl/check/bg_miss_tracker_bind.sv
rtl/check/bg_walk_cache_checker.sv
rtl/check/bg_walk_cache_bind.sv
rtl/check/bg_ptw_checker.sv
rtl/check/bg_ptw_bind.sv
rtl/check/bg_axi_rd_checker.sv
rtl/check/bg_axi_rd_bind.sv
rtl/check/bg_fence_checker.sv
rtl/check/bg_fence_bind.sv
dv/formal/bg_top_formal.sv
