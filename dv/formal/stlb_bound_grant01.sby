[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top bg_stlb_formal -G CHECK_BOUNDS=1 -G STALE_BOUND=15 -G GRANT_BOUND=10 -G INSTALL_BOUND=14 -G FENCE_BOUND=18 -G SETS=2 -G WAYS=2 -G NUM_WALKERS=1 bg_pkg.sv bg_lookup_if.sv bg_install_if.sv bg_inval_if.sv bg_rr_arbiter.sv bg_plru_logic.sv bg_sram_sp.sv bg_stlb.sv bg_stlb_checker.sv bg_stlb_bind.sv bg_stlb_formal.sv
prep -top bg_stlb_formal
chformal -assert -assert2assume t:$check n:*bound_* %d
chformal -assert -remove n:*bound_fence n:*bound_install %u n:*g_grant?2?.bound_grant %u n:*g_grant?3?.bound_grant %u

[files]
rtl/bg_pkg.sv
rtl/bg_lookup_if.sv
rtl/bg_install_if.sv
rtl/bg_inval_if.sv
rtl/bg_rr_arbiter.sv
rtl/bg_plru_logic.sv
rtl/bg_sram_sp.sv
rtl/bg_stlb.sv
rtl/check/bg_stlb_checker.sv
rtl/check/bg_stlb_bind.sv
dv/formal/bg_stlb_formal.sv
