[options]
splitnets on

# Only the read port is compared, on all of its ports. The flag turns its walker interface
# array into top-level ports.
[gold]
read_slang --allow-toplevel-iface-ports --top bg_axi_rd -G NUM_WALKERS=2 rtl/bg_pkg.sv rtl/bg_axi_rd_if.sv rtl/bg_axi_rd.sv
prep -top bg_axi_rd
async2sync

[gate]
read_slang --allow-toplevel-iface-ports --top bg_axi_rd -G NUM_WALKERS=2 build/mutants/19/rtl/bg_pkg.sv build/mutants/19/rtl/bg_axi_rd_if.sv build/mutants/19/rtl/bg_axi_rd.sv
prep -top bg_axi_rd
async2sync

# The age matrix's diagonal (bits 1 and 2 once flattened) differs between the two, and
# nothing reads it, so it is left out of the matching.
[match *]
gold-nomatch *older_q?1?
gold-nomatch *older_q?2?
gold-nomatch *older_now?1?
gold-nomatch *older_now?2?
gate-nomatch *older_q?1?
gate-nomatch *older_q?2?
gate-nomatch *older_now?1?
gate-nomatch *older_now?2?

# One partition takes one solver run instead of one per split bit.
[partition *]
merge *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
