# Slow-corner timing of a synthesized netlist

set unit $::env(UNIT)
set run_dir $::env(RUN_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set repo [file dirname [file dirname [file normalize [info script]]]]

# Read the slow-corner cells and the macros
foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$lib
}
foreach lib [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $lib
}

# Read the cell and macro views
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform/lef/fakeram*.lef $platform/lef/fakeregfile*.lef] {
  read_lef $lef
}

# Read the netlist, dropping the parameters that Yosys writes on black-box
# instances, which the reader refuses
set handle [open $run_dir/results/asap7/$unit/base/1_2_yosys.v]
set text [read $handle]
close $handle
regsub -all {#\(\s*(?:\.[A-Za-z0-9_$]+\([^()]*\)\s*,?\s*)*\)} $text {} text
regexp -line {^module\s+([A-Za-z0-9_$]+)} $text -> top
set top_netlist $run_dir/linked_$unit.v
set handle [open $top_netlist w]
puts -nonewline $handle $text
close $handle

# Read the boundary models of the parts, each timed in its own run
foreach part [split [string trim [expr {[info exists ::env(MODELS)] ? $::env(MODELS) : ""}]]] {
  if {$part ne ""} {
    puts "timing: reading the model of $part"
    read_liberty $run_dir/../$part/model_$part.lib
    exec python3 $repo/syn/model_lef.py $run_dir/../$part/model_$part.lib $run_dir/model_$part.lef
    read_lef $run_dir/model_$part.lef
  }
}
puts "timing: $unit, top $top"
read_verilog $top_netlist
link_design $top
read_sdc $repo/syn/constraint.sdc

# List every net that drives more than 16 macro pins, with its driver. Clock
# pins and the tie cells' constant nets are left out.
puts "timing: counting macro pin loads"
set loads [dict create]
set nets [dict create]
foreach macro [get_cells -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {[get_property $pin is_clock]} {
      continue
    }
    set net [get_nets -of_objects $pin]
    if {$net eq ""} {
      continue
    }
    dict incr loads [get_full_name $net]
    dict set nets [get_full_name $net] $net
  }
}
set out [open $run_dir/fanout.txt w]
dict for {name count} $loads {
  if {$count <= 16} {
    continue
  }
  set drivers [get_pins -of_objects [dict get $nets $name] -filter "direction == output"]
  if {[llength $drivers] == 0} {
    puts $out "$count $name $name port input"
    continue
  }
  set cell [get_cells -of_objects [lindex $drivers 0]]
  set kind [get_property $cell ref_name]
  if {[string match TIE* $kind]} {
    continue
  }
  set role [expr {[regexp {^(DFF|ASYNC_DFF|SDF|DHL|DLL)} $kind] ? "register" : [string match fake* $kind] ? "macro" : "logic"}]
  puts $out "$count $name [get_full_name $cell] $kind $role"
}
close $out

# Time the netlist as Yosys wrote it
set out [open $run_dir/raw.txt w]
puts $out [format "raw_wns %.1f" [expr {[sta::worst_slack_cmd max] * 1e12}]]
puts $out [format "raw_tns %.1f" [expr {[sta::total_negative_slack_cmd max] * 1e12}]]
close $out

# Buffer and size for fanout, slew and load, as placement will, but without wires
puts "timing: repairing fanout"
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design

# Write the unit's boundary model for the runs that take it as one cell
if {[info exists ::env(WRITE_MODEL)] && $::env(WRITE_MODEL) ne ""} {
  puts "timing: writing the model of $unit"
  write_timing_model -library_name model_$unit $run_dir/model_$unit.lib
}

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
