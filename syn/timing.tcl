# Slow-corner timing of a synthesized netlist

set unit $::env(UNIT)
set run_dir $::env(RUN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set results $run_dir/results/asap7/$unit/base
set repo [file dirname [file dirname [file normalize [info script]]]]

# Read the slow-corner cells and the macros
foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$lib
}
foreach lib [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $lib
}

# Link the netlist on its only module
set netlist $results/1_2_yosys.v
set handle [open $netlist]
regexp -line {^module\s+([A-Za-z0-9_$]+)} [read $handle] -> top
close $handle
puts "timing: $unit, top $top"
read_verilog $netlist
link_design $top
read_sdc $repo/syn/constraint.sdc

# Write the slack of every endpoint with its startpoint
puts "timing: searching endpoints"
set ends [find_timing_paths -path_delay max -group_path_count 2000000 -endpoint_path_count 1]
set out [open $run_dir/endpoints.txt w]
foreach path_end $ends {
  set end_pin [get_full_name [$path_end pin]]
  set start_pin [get_full_name [[[$path_end path] start_path] pin]]
  puts $out [format "%.1f %s %s" [expr {[$path_end slack] * 1e12}] $end_pin $start_pin]
}
close $out
puts "timing: [llength $ends] endpoints"

# Report the worst paths in full
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $run_dir/paths.txt
report_wns -digits 1
report_tns -digits 1
