[gold]
read_slang --top bg_miss_tracker_formal -G NUM_WALKERS=1 rtl/bg_pkg.sv rtl/bg_slot_if.sv rtl/bg_lookup_if.sv rtl/bg_wc_probe_if.sv rtl/bg_walk_if.sv rtl/bg_inval_if.sv rtl/bg_miss_tracker.sv dv/formal/bg_miss_tracker_formal.sv
prep -top bg_miss_tracker_formal
memory_map
async2sync

[gate]
read_slang --top bg_miss_tracker_formal -G NUM_WALKERS=1 build/mutants/33/rtl/bg_pkg.sv build/mutants/33/rtl/bg_slot_if.sv build/mutants/33/rtl/bg_lookup_if.sv build/mutants/33/rtl/bg_wc_probe_if.sv build/mutants/33/rtl/bg_walk_if.sv build/mutants/33/rtl/bg_inval_if.sv build/mutants/33/rtl/bg_miss_tracker.sv build/mutants/33/dv/formal/bg_miss_tracker_formal.sv
prep -top bg_miss_tracker_formal
memory_map
async2sync

# A slot is in SLOT_LOOKUP only in the cycle after its grant, when the harness answers. The slot
# state and the answer register are left out of the matching so that both sit in the proof.
[match *]
gold-nomatch u_miss_tracker.slot_state_q*
gold-nomatch u_miss_tracker.slot_lookup
gold-nomatch *rsp_valid
gold-nomatch grant_q
gate-nomatch u_miss_tracker.slot_state_q*
gate-nomatch u_miss_tracker.slot_lookup
gate-nomatch *rsp_valid
gate-nomatch grant_q

# One partition keeps the run short, and abc pdr finds the invariant that k-induction misses.
[partition *]
merge *

[strategy sby]
use sby
engine abc pdr
