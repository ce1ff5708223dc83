# Fails when any input port other than the clock reaches an output port without a flip-flop
source $::env(SCRIPTS_DIR)/load.tcl

# PORT_CHECK_DESIGN and PORT_CHECK_SDC can name other files of the results folder (1_synth.odb)
set design_file 2_floorplan.odb
set sdc_file 2_floorplan.sdc
if { [env_var_exists_and_non_empty PORT_CHECK_DESIGN] } {
  set design_file $::env(PORT_CHECK_DESIGN)
}
if { [env_var_exists_and_non_empty PORT_CHECK_SDC] } {
  set sdc_file $::env(PORT_CHECK_SDC)
}
load_design $design_file $sdc_file

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
if { [llength $inputs] == 0 || [llength $outputs] == 0 } {
  puts "port paths: no ports found in $design_file"
  exit 1
}

# Unconstrained paths are included so that a port left out of the SDC still counts.
# One path per output port is enough to name the offending pair.
set path_ends [find_timing_paths -from $inputs -to $outputs -unconstrained \
  -path_delay max -group_path_count [llength $outputs] -endpoint_path_count 1]

set pairs {}
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  lappend pairs [list $end $start]
}

# Treelet match stage and the APB write into the treelet table, timed at WC for the README
foreach {label from_pins to_cells} {
  "treelet match" {} u_keygen/treelet4_r*
  "APB into the treelet table" i_apb_paddr* u_regs/u_tree/o_treelets*
} {
  set to_pins [get_pins -quiet -of_objects [get_cells -quiet $to_cells] -filter "direction == input"]
  if { [llength $to_pins] == 0 } {
    puts "watched path: FAIL, no cells match $to_cells"
    exit 1
  }
  if { $from_pins eq "" } {
    set path [find_timing_paths -path_delay max -to $to_pins -scene WC]
  } else {
    set path [find_timing_paths -path_delay max -from [get_ports $from_pins] -to $to_pins -scene WC]
  }
  puts [format "watched path: %s, slack %.1f ps at WC, %s to %s" $label \
    [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

puts "port paths: [llength $inputs] input bits, [llength $outputs] output bits, $design_file"
if { [llength $pairs] == 0 } {
  puts "port paths: no path from an input port to an output port"
  exit 0
}

foreach pair [lsort -index 0 $pairs] {
  puts [format "  %-24s <- %s" [lindex $pair 0] [lindex $pair 1]]
}
puts "port paths: FAIL, an input port reaches [llength $pairs] output port bits combinationally"
exit 1
