# Timing of the assembled block from the glue netlist and the units' routed netlists

# The flow runs this with FLOW_VARIANT=glue, so the units sit next to the results folder

set top $::env(DESIGN_NAME)
set glue_netlist $::env(RESULTS_DIR)/1_2_yosys.v
set work_dir $::env(OBJECTS_DIR)/block_sta
file mkdir $work_dir

set unit_root [file dirname $::env(RESULTS_DIR)]

set failures {}

proc fail { message } {
  global failures
  lappend failures $message
  puts "block sta: FAIL, $message"
}

proc read_text { path } {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc module_names { text } {
  set names {}
  foreach {match name} [regexp -all -inline -line {^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)} $text] {
    lappend names $name
  }
  return $names
}

# Liberty, one scene per corner. The ASAP7 libraries repeat a few harmless warnings, and the
# macro libraries are read once for every corner.
suppress_msg 1111 1140 1212
if { [lsort $::env(CORNERS)] ne {BC WC} } {
  puts "block sta: FAIL, the corners are $::env(CORNERS), not WC and BC"
  exit 1
}
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib_file $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib_file
  }
}

# Units are the glue's instances that are not library cells
if { ![file exists $glue_netlist] } {
  puts "block sta: FAIL, glue netlist $glue_netlist is missing"
  exit 1
}
# Yosys writes every parameter of a black box, derived ones too, on its instance. OpenSTA
# cannot read instance parameters, so they are dropped in a copy: the units were laid out
# with their default parameters and a mismatch shows up as a port width error at link.
set glue_text [regsub -all {(\n  \S+) #\(\n(?:    [^\n]*\n)*?  \) (\S+ \()} \
  [read_text $glue_netlist] {\1 \2}]
set glue_copy $work_dir/glue.v
set channel [open $glue_copy w]
puts -nonewline $channel $glue_text
close $channel
set unit_instances {}
foreach {match cell_type instance} [regexp -all -inline -line {^\s+(\S+)\s+(\S+)\s+\($} $glue_text] {
  if { [llength [get_lib_cells -quiet */$cell_type]] == 0 } {
    dict lappend unit_instances $cell_type $instance
  }
}
if { [dict size $unit_instances] == 0 } {
  puts "block sta: FAIL, no unit instances in $glue_netlist"
  exit 1
}
# A unit missing from the black boxes would be timed flat in the glue, without its layout
foreach unit $::env(SYNTH_BLACKBOXES) {
  if { ![dict exists $unit_instances $unit] } {
    fail "$unit is not a black box of the glue"
  }
}

# Netlist and parasitics of each unit
set unit_netlists {}
set unit_spefs {}
foreach unit [lsort [dict keys $unit_instances]] {
  set found $unit_root/$unit
  if { [file exists $found/6_final.v] && [file exists $found/6_final.spef] } {
    dict set unit_netlists $unit $found/6_final.v
    dict set unit_spefs $unit $found/6_final.spef
  } else {
    fail "$unit has no 6_final.v with 6_final.spef"
  }
}
if { [llength $failures] > 0 } {
  exit 1
}

# Module names must be unique over all netlists. A unit whose netlist repeats a name
# defined elsewhere is read from a copy with its own modules renamed.
set definitions [dict create]
foreach name [module_names $glue_text] {
  dict lappend definitions $name glue
}
set unit_texts {}
foreach unit [dict keys $unit_netlists] {
  set text [read_text [dict get $unit_netlists $unit]]
  dict set unit_texts $unit $text
  foreach name [module_names $text] {
    dict lappend definitions $name $unit
  }
}
set netlists [list $glue_copy]
foreach unit [dict keys $unit_netlists] {
  set text [dict get $unit_texts $unit]
  set renames {}
  foreach name [module_names $text] {
    if { $name eq $unit || [llength [dict get $definitions $name]] < 2 } {
      continue
    }
    set new_name ${unit}__[regsub -all {[^A-Za-z0-9_]} [string trimleft $name \\] _]
    lappend renames "module $name " "module $new_name " "module ${name}(" "module ${new_name}(" \
      "\n  $name " "\n  $new_name "
  }
  if { [llength $renames] == 0 } {
    lappend netlists [dict get $unit_netlists $unit]
    continue
  }
  puts "block sta: $unit renames [expr { [llength $renames] / 6 }] modules defined elsewhere too"
  set copy $work_dir/$unit.v
  set channel [open $copy w]
  puts -nonewline $channel [string map $renames $text]
  close $channel
  lappend netlists $copy
}
unset unit_texts glue_text

foreach netlist $netlists {
  read_verilog $netlist
}
# Every link warning fails too, because a port missing on a unit leaves its net open
sta::redirect_string_begin
set link_error [catch { link_design -no_black_boxes $top } message]
set link_log [string trim [sta::redirect_string_end]]
if { $link_log ne "" } {
  puts $link_log
}
if { $link_error || ![sta::network_is_linked] || [regexp {Warning|Error} $link_log] } {
  puts "block sta: FAIL, $top does not link cleanly $message"
  exit 1
}

read_sdc $::env(SDC_FILE)
set_propagated_clock [get_clocks core_clock]
if { [llength $unreferenced_ports] > 0 } {
  fail "ports without a flip-flop for their hold budget: [lrange $unreferenced_ports 0 9]"
}

# Top-level wires. OpenSTA files a unit's parasitics under the top-level net above the
# unit's port and times a load with its wire only when the net's driver reaches it through
# them, so each top-level net that reaches a unit is read first, with its pins joined at the
# driver through 1 mOhm and no capacitance. Without it every load outside the driver's unit
# lost its wire, and on i_clk every unit lost the wire to the roots of its clock trees.
proc spef_name { name } {
  set result ""
  set escaped 0
  foreach char [split $name ""] {
    if { $escaped || $char eq "\\" || [regexp {^[][A-Za-z0-9_]$} $char] } {
      set escaped [expr { !$escaped && $char eq "\\" }]
      append result $char
    } else {
      append result "\\$char"
    }
  }
  return $result
}

proc spef_direction { object } {
  switch -- [get_property $object direction] {
    input { return I }
    output { return O }
    default { return B }
  }
}

set top_spef $work_dir/top_wires.spef
set channel [open $top_spef w]
puts $channel "*SPEF \"ieee 1481-1999\"\n*DESIGN \"$top\"\n*DATE \"\"\n*VENDOR \"\"\n*PROGRAM \"block_sta.tcl\""
puts $channel "*VERSION \"\"\n*DESIGN_FLOW \"NAME_SCOPE LOCAL\" \"PIN_CAP NONE\"\n*DIVIDER /\n*DELIMITER :"
puts $channel "*BUS_DELIMITER \[\]\n*T_UNIT 1 NS\n*C_UNIT 1 PF\n*R_UNIT 1 OHM\n*L_UNIT 1 HENRY\n"
set unit_instance_names [concat {*}[dict values $unit_instances]]
set top_wires 0
foreach net [get_nets *] {
  set connections {}
  set nodes {}
  set drivers {}
  set reaches_unit 0
  foreach port [get_ports -quiet -of_objects $net] {
    set node [spef_name [get_name $port]]
    set direction [spef_direction $port]
    lappend connections "*P $node $direction"
    lappend nodes $node
    if { $direction eq "I" } {
      lappend drivers $node
    }
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    set instance [get_name [$pin instance]]
    if { [lsearch -exact $unit_instance_names $instance] >= 0 } {
      set reaches_unit 1
    }
    set node "[spef_name $instance]:[spef_name [$pin port_name]]"
    set direction [spef_direction $pin]
    lappend connections "*I $node $direction"
    lappend nodes $node
    if { $direction eq "O" } {
      lappend drivers $node
    }
  }
  if { !$reaches_unit || [llength $nodes] < 2 } {
    continue
  }
  set root [lindex [concat $drivers $nodes] 0]
  puts $channel "*D_NET [spef_name [get_name $net]] 0\n*CONN\n[join $connections \n]\n*RES"
  set index 0
  foreach node $nodes {
    if { $node ne $root } {
      puts $channel "[incr index] $root $node 0.001"
    }
  }
  puts $channel "*END\n"
  incr top_wires
}
close $channel

sta::redirect_string_begin
set spef_error [catch {
  read_spef $top_spef
  foreach unit [dict keys $unit_spefs] {
    foreach instance [dict get $unit_instances $unit] {
      read_spef -path $instance [dict get $unit_spefs $unit]
    }
  }
} message]
set spef_log [string trim [sta::redirect_string_end]]
if { $spef_log ne "" } {
  puts $spef_log
}
if { $spef_error || [regexp {Warning|Error} $spef_log] } {
  fail "parasitics do not read cleanly $message"
}

# A driver that reaches only some of its loads has lost a wire. Glue cells have no layout,
# so wholly unannotated drivers are expected.
sta::redirect_string_begin
report_parasitic_annotation
set annotation [sta::redirect_string_end]
if { ![regexp {Found (\d+) partially unannotated drivers} $annotation match partial] } {
  fail "no parasitic annotation report"
} elseif { $partial > 0 } {
  fail "$partial drivers reach only some of their loads through parasitics"
}

puts ""
puts "block sta: constraints [file tail $::env(SDC_FILE)], propagated clocks"
puts "block sta: $top_wires top-level wires join the units' parasitics and carry only pin loads"
foreach unit [lsort [dict keys $unit_instances]] {
  puts [format "  %-14s %-12s routed netlist and parasitics" $unit [join [dict get $unit_instances $unit] " "]]
}

# Unconstrained endpoints, unclocked registers and combinational loops. None is expected:
# every port has a budget and every register is clocked from i_clk.
foreach error [sta::check_timing_cmd 0 0 0 1 1 1 0] {
  fail [lindex $error 0]
  foreach object [lrange $error 1 20] {
    puts "  $object"
  }
  if { [llength $error] > 21 } {
    puts "  ... [expr { [llength $error] - 21 }] more"
  }
}

# The unit a pin belongs to, glue for the top's own cells, port for the block's ports
proc owner { pin } {
  global unit_instances
  set name [get_full_name $pin]
  set first [lindex [split $name /] 0]
  foreach instances [dict values $unit_instances] {
    if { [lsearch -exact $instances $first] >= 0 } {
      return $first
    }
  }
  if { [llength [split $name /]] == 1 } {
    return port
  }
  return glue
}

# Worst slack and violating endpoints of each corner
proc compare_slack { first second } {
  set difference [expr { [get_property $first slack] - [get_property $second slack] }]
  return [expr { $difference < 0 ? -1 : ($difference > 0 ? 1 : 0) }]
}

set pair_reports {}
puts ""
puts [format "%-8s %-6s %12s %12s" corner check "worst (ps)" violating]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path_ends [find_timing_paths -scenes $corner -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 1e30]
    set worst ""
    set violating 0
    foreach path_end $path_ends {
      set slack [get_property $path_end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        incr violating
      }
    }
    if { $worst eq "" } {
      fail "no constrained $check paths at $corner"
      continue
    }
    puts [format "%-8s %-6s %12.1f %12d" $corner $check $worst $violating]
    if { $violating > 0 } {
      fail "$violating endpoints violate $check at $corner"
      set shown 0
      foreach path_end [lsort -command compare_slack $path_ends] {
        if { [get_property $path_end slack] >= 0 || [incr shown] > 5 } {
          break
        }
        puts [format "  %10.1f %s -> %s" [get_property $path_end slack] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }

      # Violating endpoints by launching and capturing unit, so a budget fix can go to the
      # units concerned. Path ends do not outlive the next search, so only text is kept.
      set pairs [dict create]
      foreach path_end $path_ends {
        set slack [get_property $path_end slack]
        if { $slack >= 0 } {
          continue
        }
        set startpoint [get_property $path_end startpoint]
        set endpoint [get_property $path_end endpoint]
        set pair "[owner $startpoint] > [owner $endpoint]"
        set path "[get_full_name $startpoint] -> [get_full_name $endpoint]"
        if { ![dict exists $pairs $pair] } {
          dict set pairs $pair [list 0 $slack $path]
        }
        lassign [dict get $pairs $pair] count worst worst_path
        if { $slack < $worst } {
          set worst $slack
          set worst_path $path
        }
        dict set pairs $pair [list [incr count] $worst $worst_path]
      }
      set lines [list "" "Violating $check endpoints at $corner by launching and capturing unit" \
        [format "%-34s %10s %10s  %s" units endpoints "worst (ps)" "worst path"]]
      foreach pair [lsort [dict keys $pairs]] {
        lassign [dict get $pairs $pair] count worst worst_path
        lappend lines [format "%-34s %10d %10.1f  %s" $pair $count $worst $worst_path]
      }
      lappend pair_reports {*}$lines
    }
  }
}
foreach line $pair_reports {
  puts $line
}

# Register-to-register paths through a unit port, the ones the unit budgets do not cover.
# Unit ports except the clock, which takes the name of the block's clock port
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set boundary_pins {}
foreach instances [dict values $unit_instances] {
  foreach instance $instances {
    foreach pin [get_pins $instance/*] {
      if { [lsearch -exact $clock_ports [lindex [split [get_full_name $pin] /] end]] < 0 } {
        lappend boundary_pins $pin
      }
    }
  }
}
set path_report $::env(REPORTS_DIR)/block_sta_paths.rpt
file mkdir $::env(REPORTS_DIR)
file delete $path_report
set registers [all_registers -clock_pins]
set register_inputs [all_registers -data_pins]
foreach {check delay} {setup max hold min} {
  set rows {}
  foreach corner $::env(CORNERS) {
    set path_ends [find_timing_paths -from $registers -through $boundary_pins \
      -to $register_inputs -scenes $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $path_ends {
      set owners {}
      foreach point [get_property $path_end points] {
        set unit [owner [get_property $point pin]]
        if { [lindex $owners end] ne $unit } {
          lappend owners $unit
        }
      }
      lappend rows [list [get_property $path_end slack] $corner [join $owners >] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
  report_checks -from $registers -through $boundary_pins -to $register_inputs \
    -path_delay $delay -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
    -format full_clock_expanded -fields {capacitance slew fanout} -digits 1 >> $path_report
  puts ""
  puts "Worst $check paths between registers through a unit port"
  puts [format "%10s %-6s %-30s %s" "slack (ps)" corner units "startpoint -> endpoint"]
  set rows [lsort -real -index 0 $rows]
  foreach row [lrange $rows 0 9] {
    lassign $row slack corner owners startpoint endpoint
    puts [format "%10.1f %-6s %-30s %s -> %s" $slack $corner $owners $startpoint $endpoint]
  }
  foreach corner $::env(CORNERS) {
    set row [lsearch -inline -exact -index 1 $rows $corner]
    if { $row eq "" } {
      fail "no $check path between units at $corner"
      continue
    }
    lassign $row slack corner owners startpoint endpoint
    puts [format "block sta: worst %s between units at %s %.1f ps, %s, %s -> %s" $check $corner \
      $slack $owners $startpoint $endpoint]
  }
}

# Watched paths, worst setup at WC. Each names the unit pins it runs through, in order.
set watched {
  {"input unit admission (review row H7)" {u_ingest/o_admit*}}
  {"context states through the input round robin to its admission" {u_ingest/i_ctx_state* u_ingest/o_admit*}}
}
puts ""
foreach entry $watched {
  lassign $entry label patterns
  set through_args {}
  foreach pattern $patterns {
    set pins [get_pins -quiet $pattern]
    if { [llength $pins] == 0 } {
      fail "no pins match $pattern"
      continue
    }
    lappend through_args -through $pins
  }
  if { [llength $through_args] != 2 * [llength $patterns] } {
    continue
  }
  set path [find_timing_paths {*}$through_args -path_delay max -scenes WC]
  if { [llength $path] == 0 } {
    fail "no timed path for $label"
    continue
  }
  puts [format "watched path: %s, slack %.1f ps at WC, %s to %s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  report_checks {*}$through_args -path_delay max -scenes WC -format full_clock_expanded \
    -fields {capacitance slew fanout} -digits 1 >> $path_report
}

# What the surroundings must meet at each corner, counted from the edge at i_clk: the
# time until which every input must stay unchanged, and the earliest time an output changes
puts ""
foreach corner $::env(CORNERS) {
  set input_hold ""
  foreach port [all_inputs -no_clocks] {
    set path [find_timing_paths -from $port -path_delay min -scenes $corner]
    if { [llength $path] == 0 } {
      continue
    }
    set launch [get_property [lindex [get_property $path points] 0] arrival]
    set needed [expr { $launch - [get_property $path slack] }]
    if { $input_hold eq "" || $needed > [lindex $input_hold 0] } {
      set input_hold [list $needed [get_full_name $port]]
    }
  }
  set output_change ""
  foreach port [all_outputs] {
    set path [find_timing_paths -to $port -path_delay min -scenes $corner]
    if { [llength $path] == 0 } {
      continue
    }
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    if { $output_change eq "" || $arrival < [lindex $output_change 0] } {
      set output_change [list $arrival [get_full_name $port]]
    }
  }
  if { $input_hold eq "" || $output_change eq "" } {
    fail "no hold path through the block's ports at $corner"
    continue
  }
  puts [format "block sta: ports at %s, inputs held %.1f ps after the edge at i_clk (%s),\
 outputs change from %.1f ps (%s)" $corner {*}$input_hold {*}$output_change]
}

puts ""
puts "block sta: full paths in $path_report"
if { [llength $failures] > 0 } {
  puts "block sta: FAIL, [llength $failures] problems"
  exit 1
}
puts "block sta: clean"
exit 0
