[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top bg_port_formal -G CHECK_BOUNDS=1 -G FILL_BOUND=186 -G READY_BOUND=0 -G RESPONSE_BOUND=562 -G UTLB_ENTRIES=4 bg_pkg.sv bg_slot_if.sv bg_inval_if.sv bg_plru_logic.sv bg_utlb.sv bg_port.sv bg_port_checker.sv bg_utlb_checker.sv bg_port_bind.sv bg_port_formal.sv
prep -top bg_port_formal
chformal -assert -assert2assume t:$check a:src=*_checker.sv* %i

[files]
rtl/bg_pkg.sv
rtl/bg_slot_if.sv
rtl/bg_inval_if.sv
rtl/bg_plru_logic.sv
rtl/bg_utlb.sv
rtl/bg_port.sv
rtl/check/bg_port_checker.sv
rtl/check/bg_utlb_checker.sv
rtl/check/bg_port_bind.sv
dv/formal/bg_port_formal.sv
