[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_miss_tracker_formal -G NUM_WALKERS=2 -G WALKER_PER_HART=1 -G CHECK_BOUNDS=1 -G GRANT_BOUND=12 -G WALK_BOUND=9 -G RELEASE_BOUND=16 -G FENCE_BOUND=20 -G FRESH_BOUND=14 -G QUEUE_STARTS=1 -G FREE_TOTAL=29 bg_pkg.sv bg_slot_if.sv bg_lookup_if.sv bg_wc_probe_if.sv bg_walk_if.sv bg_inval_if.sv bg_miss_tracker.sv bg_miss_tracker_checker.sv bg_miss_tracker_bind.sv bg_miss_tracker_formal.sv
prep -top bg_miss_tracker_formal

[files]
rtl/bg_pkg.sv
rtl/bg_slot_if.sv
rtl/bg_lookup_if.sv
rtl/bg_wc_probe_if.sv
rtl/bg_walk_if.sv
rtl/bg_inval_if.sv
rtl/bg_miss_tracker.sv
rtl/check/bg_miss_tracker_checker.sv
rtl/check/bg_miss_tracker_bind.sv
dv/formal/bg_miss_tracker_formal.sv
