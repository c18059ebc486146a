proc

# LATCHES
# The clock gate wrapper holds the only intended latch.
select -list t:$*latch* bg_clock_gate*/* %d
select -assert-none t:$*latch* bg_clock_gate*/* %d

# UNDRIVEN NETS
# read_slang ties an undriven variable to x, so each module is searched for named nets that are
# left on x or on nothing and are read by a cell or leave through an output port. Unread nets are
# skipped, because function arguments remain as unread undriven wires.
setundef -undriven -anyseq
opt_clean
select -set undriven t:$anyseq %co:+[Y] w:* %i w:$* %d
select -set read t:* %ci w:* %i o:* %u
select -list @undriven @read %i
select -assert-none @undriven @read %i

# LOOPS AND MULTIPLE DRIVERS
flatten
check -assert
