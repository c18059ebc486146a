current_design $::env(DESIGN_NAME)

# CLOCK
# ASAP7 libraries use picoseconds. 3000 ps is 333 MHz.
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# PORT CLOCK
# The neighbours' flops sit on the same clock tree as the block's, so their edge comes after the
# tree's insertion delay, not at the clk pin. That edge is modelled once, as a virtual clock, and
# every input and output delay is timed against it, so both hold checks can fail. Its source
# latency is the earliest clock arrival in the tree at the fast corner (211 ps after clock tree
# synthesis of the small build). A virtual clock's latency needs -source to survive clock tree
# synthesis in the flow.
set port_clock_latency 211
create_clock -name port_clk -period $clk_period
set_clock_latency -source $port_clock_latency [get_clocks port_clk]

set_clock_uncertainty -setup 100 [get_clocks {clk port_clk}]
set_clock_uncertainty -hold 20 [get_clocks {clk port_clk}]

# PORT BUDGETS
# Delays outside the block, from the port clock edge. The minimum input delay is a neighbour
# flop's clock-to-output.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min 40
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 50

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk qreq_n}} {
    lappend data_inputs $port
  }
}

set_input_delay -max $input_delay_max -clock port_clk $data_inputs
set_input_delay -min $input_delay_min -clock port_clk $data_inputs
set_output_delay -max $output_delay_max -clock port_clk [all_outputs]
set_output_delay -min $output_delay_min -clock port_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# ASYNCHRONOUS INPUT
# qreq_n has no timing relation to clk. It is sampled only by the two-flop synchronizer in bg_sync,
# so its paths are false. The delays only keep every port constrained for min and max.
set_input_delay -max $input_delay_max -clock port_clk [get_ports qreq_n]
set_input_delay -min $input_delay_min -clock port_clk [get_ports qreq_n]
set_false_path -from [get_ports qreq_n]
