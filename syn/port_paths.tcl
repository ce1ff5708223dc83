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

# The FP16 build's store banks keep their halves in 256 x 128 macros, which no unit of the
# FP32 build uses, so the netlist itself tells the builds apart. PAYLOAD_FP16 from make synth
# must agree with it.
set fp16_build 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getName] eq "fakeram_256x128" } {
    set fp16_build 1
    break
  }
}
if { [env_var_exists_and_non_empty PAYLOAD_FP16]
     && ($::env(PAYLOAD_FP16) eq "1") != $fp16_build } {
  puts "watched path: FAIL, PAYLOAD_FP16 is $::env(PAYLOAD_FP16) but $design_file\
    [expr { $fp16_build ? "holds" : "has no" }] fakeram_256x128"
  exit 1
}

# Watched paths, timed at WC for the README: label, start and end cell patterns. A start is
# empty, input ports, or the flip-flops of a pattern whose bit index lies in a range.
set watched {
  {"treelet match" {} u_keygen/treelet4_r*}
  {"APB into the treelet table" {ports i_apb_paddr*} u_regs/u_tree/o_treelets*}
  {"input round robin into the output stage" {} {u_ingest/o_store_wr_data* u_ingest/o_store_wr_slot*}}
}

# Rounding and widening of the FP16 build. Rays are rounded on their way into the input
# buffers and the restore head. The halves are bits 0 to 127 of the input unit's output
# stage and of the store's read register (both named after their ports). Starting from those
# bits alone keeps the load enables and the TUSER fields out of the figures.
if { $fp16_build } {
  lappend watched \
    {"binary16 rounding into the input buffers" {ports i_ray*_tdata*} u_ingest/g_input*data_r*} \
    {"binary16 rounding into the restore head" {} u_ingest/u_restore.o_data*} \
    {"widening into keygen" {cells u_ingest/o_store_wr_data* 0 127}
      {u_keygen/tag1_r* u_keygen/axis1_r* u_keygen/dominant1_r*}} \
    {"widening into the beat buffer" {cells u_store/o_rd_data* 0 127}
      u_dispatch/u_beat_fifo/mem_r*}
}

foreach entry $watched {
  lassign $entry label from to_patterns

  set to_pins {}
  foreach pattern $to_patterns {
    set pins [get_pins -quiet -of_objects [get_cells -quiet $pattern] -filter "direction == input"]
    if { [llength $pins] == 0 } {
      puts "watched path: FAIL, no cells match $pattern"
      exit 1
    }
    lappend to_pins {*}$pins
  }

  set from_args {}
  if { [lindex $from 0] eq "ports" } {
    set from_args [list -from [get_ports [lindex $from 1]]]
  } elseif { [lindex $from 0] eq "cells" } {
    lassign $from kind pattern low high
    set start_cells {}
    foreach cell [get_cells -quiet $pattern] {
      if { [regexp {\[([0-9]+)\\?\][^\[]*$} [get_full_name $cell] -> bit]
           && $bit >= $low && $bit <= $high } {
        lappend start_cells $cell
      }
    }
    if { [llength $start_cells] == 0 } {
      puts "watched path: FAIL, no cells match $pattern with a bit index from $low to $high"
      exit 1
    }
    set from_args [list -from $start_cells]
  }

  set path [find_timing_paths -path_delay max {*}$from_args -to $to_pins -scene WC]
  if { [llength $path] == 0 } {
    puts "watched path: FAIL, no timed path for $label"
    exit 1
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
