[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --libmap gate.map --top bg_port_miter_config -G UTLB_ENTRIES=2 bg_pkg.sv bg_slot_if.sv bg_inval_if.sv bg_plru_logic.sv bg_utlb.sv bg_port.sv bg_port_miter.sv
prep -top bg_port_miter

[file gate.map]
library gate gate/bg_port.sv;

[files]
rtl/bg_pkg.sv
rtl/bg_slot_if.sv
rtl/bg_inval_if.sv
rtl/bg_plru_logic.sv
rtl/bg_utlb.sv
rtl/bg_port.sv
gate/bg_port.sv build/mutants/34/rtl/bg_port.sv
dv/mutants/bg_port_miter.sv
