# 360 MHz on one clock

set period 2778
set io_max [expr {$period * 0.2}]

# Every port meets a flop of the same clock tree in the neighbouring unit, so
# the earliest input change comes one insertion delay plus a clock-to-output
# after the edge. 10% of the period stands for both; with 0 the layout would
# pad every input-to-flop path with the whole insertion delay of this unit.
set io_min [expr {$period * 0.1}]

create_clock -name clk -period $period [get_ports i_clk]

# Ports
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Time no path from the reset pin in synthesis, because the reset net is not
# buffered until placement. Layout runs set MK_LAYOUT and time it in full.
if {![info exists ::env(MK_LAYOUT)]} {
  set_false_path -from [get_ports i_rst_n]
}
