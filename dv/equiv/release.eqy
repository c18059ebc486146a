[options]
splitnets on

# Release 1.0 against this tree. make equiv-release-<build> writes both command files into the
# folder it runs eqy in.
[gold]
read_slang -D BG_ASAP7 --top bg_tlb_top -f release.f

[gate]
read_slang -D BG_ASAP7 --top bg_tlb_top -f current.f

# MACROS AND CLOCK GATE
# The fakeram modules carry the blackbox attribute, so both sides hold the same black box, as
# in the flow. eqy then needs every macro pin on matched nets, which compares the tiling in
# bg_sram_sp bit by bit without modelling the macro contents.
#
# The ICG cell is the model from dv/gates on both sides, folded into enables on the walker
# flops, because the sat strategy ignores clock pins. The enable of bg_clock_gate is then part
# of each walker flop's next state, and every flop must sit on clk. formalff does not take the
# model's $logic_and, so that one cell is mapped to a gate first.
[script]
prep -top bg_tlb_top
simplemap w:*.u_icg.GCLK %ci2 t:$logic_and %i
formalff -declockgate
select -assert-none t:*ff* t:*dff* %u w:clk %co1:+[CLK] %d
memory_map
async2sync

[strategy sat]
use sat
depth 5
timeout 600
