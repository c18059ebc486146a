[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top bg_walk_formal -G NUM_WALKERS=2 -G CHECK_BOUNDS=1 -G ADDRESS_BOUND=0 -G MEMORY_LATENCY=2 -G INSTALL_BOUND=16 -G WALK_BOUND=9 -G RELEASE_BOUND=16 bg_pkg.sv bg_wc_probe_if.sv bg_walk_if.sv bg_install_if.sv bg_inval_if.sv bg_axi_rd_if.sv bg_clock_gate_formal.sv bg_plru_logic.sv bg_walk_cache.sv bg_ptw.sv bg_axi_rd.sv bg_walk_cache_checker.sv bg_walk_cache_bind.sv bg_ptw_checker.sv bg_ptw_bind.sv bg_axi_rd_checker.sv bg_axi_rd_bind.sv bg_walk_formal.sv
prep -top bg_walk_formal
chformal -assert -remove t:$check a:src=*bg_walk_cache_checker.sv* %i

[files]
rtl/bg_pkg.sv
rtl/bg_wc_probe_if.sv
rtl/bg_walk_if.sv
rtl/bg_install_if.sv
rtl/bg_inval_if.sv
rtl/bg_axi_rd_if.sv
dv/formal/bg_clock_gate_formal.sv
rtl/bg_plru_logic.sv
rtl/bg_walk_cache.sv
rtl/bg_ptw.sv
rtl/bg_axi_rd.sv
rtl/check/bg_walk_cache_checker.sv
rtl/check/bg_walk_cache_bind.sv
rtl/check/bg_ptw_checker.sv
rtl/check/bg_ptw_bind.sv
rtl/check/bg_axi_rd_checker.sv
rtl/check/bg_axi_rd_bind.sv
dv/formal/bg_walk_formal.sv
