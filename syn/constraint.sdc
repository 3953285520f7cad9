# 360 MHz on one clock

set period 2778
set io_max [expr {$period * 0.2}]

# Every port meets a flop of the same clock tree in the neighbouring unit, so
# the earliest input change comes one insertion delay plus a clock-to-output
# after the edge. The minimum takes the shortest of each at the fast corner
# (BC). The earliest routed clock sink of the laid-out units is the gate input
# unit's, 33.5 ps (make pnr-gates), whose 44 flops hang off a tree of two
# buffers, taken as 30 ps to leave room for the tree to change between runs.
# The smallest CLK to QN delay of DFFHQNx1_ASAP7_75t_R in the FF library is
# 32 ps. The slow corner's figures (125 ps and 68 ps) are larger, and the SDC
# takes one minimum for both corners, so the slow corner is checked with the
# fast corner's smaller figure.
set io_insertion 30
set io_clock_to_output 32
set io_min [expr {$io_insertion + $io_clock_to_output}]

create_clock -name clk -period $period [get_ports i_clk]

# Ports
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
# Hold across a boundary is checked at the receiving unit's inputs
set_output_delay -clock clk -min 0 [all_outputs]

# Time no path from the reset pin in synthesis, because the reset net is not
# buffered until placement. Layout runs set MK_LAYOUT and time it in full.
if {![info exists ::env(MK_LAYOUT)]} {
  set_false_path -from [get_ports i_rst_n]
}
