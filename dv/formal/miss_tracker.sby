[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top bg_miss_tracker_formal bg_pkg.sv bg_slot_if.sv bg_lookup_if.sv bg_wc_probe_if.sv bg_walk_if.sv bg_inval_if.sv bg_miss_tracker.sv bg_miss_tracker_checker.sv bg_miss_tracker_bind.sv bg_miss_tracker_formal.sv
prep -top bg_miss_tracker_formal
# At two walkers abc pdr did not settle the two-lookup limit within 15 minutes, so
# miss_tracker_lookups proves it by k-induction with lemmas of its own.
chformal -assert -remove n:*two_lookups*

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
