# 384 MHz, times in picoseconds
# The same constraints serve the block and, in make pnr, each unit on its own

set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Setup budgets: a third of the period outside the block, counted from the edge at i_clk.
# They sit on a virtual clock with that edge, so that the hold budgets below can count
# from a flip-flop's clock on core_clock. OpenSTA keeps one reference pin per port and
# clock, for both the minimum and the maximum.
create_clock -name io_clock -period $clk_period
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.33}] -clock io_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock io_clock [all_outputs]

# Hold budgets. The surrounding flip-flops take the clock when ours do, change their
# outputs no earlier than 25 ps after it and need their inputs held for 20 ps after it.
# Each port counts from the clock pin of a flip-flop that it reaches, so the budgets follow
# the clock tree's own delay at each corner. A port that reaches no flip-flop counts from
# the first one of the design (in the assembled block, the first one inside a unit), and
# with no flip-flop at all (the glue with its units as black boxes) from the edge at i_clk.
# make pnr-sta fails on a port left without one.
set io_change_after_clock 25
set io_hold_after_clock 20

set unit_name ath_rsu
if { [info exists ::env(DESIGN_NAME)] } {
  set unit_name $::env(DESIGN_NAME)
}

# Register pins by name: each clock, data and output pin to its register's clock pin
set clock_of_instance [dict create]
set register_clocks [dict create]
foreach clock_pin [all_registers -edge_triggered -clock_pins] {
  dict set clock_of_instance [get_full_name [$clock_pin instance]] $clock_pin
  dict set register_clocks [get_full_name $clock_pin] $clock_pin
}
foreach pin [concat [all_registers -edge_triggered -data_pins] \
  [all_registers -edge_triggered -output_pins]] {
  set instance [get_full_name [$pin instance]]
  if { [dict exists $clock_of_instance $instance] } {
    dict set register_clocks [get_full_name $pin] [dict get $clock_of_instance $instance]
  }
}
# In the assembled block the top's own reset flip-flop has no clock tree, so a port counts
# from a flip-flop inside a unit where it reaches one
proc units_first { names pattern } {
  global unit_name
  set names [lsort $names]
  if { $unit_name eq "ath_rsu" } {
    set names [concat [lsearch -all -inline $names $pattern] [lsearch -all -inline -not $names $pattern]]
  }
  return $names
}

set first_register_clock ""
if { [dict size $clock_of_instance] > 0 } {
  set first_register_clock [dict get $clock_of_instance \
    [lindex [units_first [dict keys $clock_of_instance] */*] 0]]
}

proc reference_clock_pin { pins } {
  global register_clocks first_register_clock
  set names {}
  foreach pin $pins {
    lappend names [get_full_name $pin]
  }
  foreach name [units_first $names */*/*] {
    if { [dict exists $register_clocks $name] } {
      return [dict get $register_clocks $name]
    }
  }
  return $first_register_clock
}

set unreferenced_ports {}
proc set_hold_budget { port direction delay } {
  global unreferenced_ports
  if { $direction eq "input" } {
    set reference [reference_clock_pin [get_fanout -from $port -flat -endpoints_only]]
    set command set_input_delay
  } else {
    set reference [reference_clock_pin [get_fanin -to $port -flat -startpoints_only]]
    set command set_output_delay
  }
  if { $reference eq "" } {
    lappend unreferenced_ports [get_full_name $port]
    $command -min $delay -add_delay -clock core_clock $port
  } else {
    $command -min $delay -add_delay -clock core_clock -reference_pin $reference $port
  }
}

# Ports with hold budgets of their own below
set own_budget_ports {}
if { $unit_name ne "ath_rsu" } {
  lappend own_budget_ports i_rst_n
}
if { $unit_name eq "ath_ingest" } {
  foreach port [get_ports o_store_wr_*] {
    lappend own_budget_ports [get_full_name $port]
  }
}

foreach port $non_clock_inputs {
  if { [get_full_name $port] ni $own_budget_ports } {
    set_hold_budget $port input $io_change_after_clock
  }
}
foreach port [all_outputs] {
  if { [get_full_name $port] ni $own_budget_ports } {
    set_hold_budget $port output [expr { -$io_hold_after_clock }]
  }
}

# Exceptions of a unit laid out on its own
if { $unit_name ne "ath_rsu" } {
  # The top's reset flip-flop has no clock tree in front of it, so its output can change
  # right after the edge at a unit's clock pin
  set_input_delay -min 0 -add_delay -clock core_clock [get_ports i_rst_n]
  if { $unit_name eq "ath_ingest" } {
    # The store's macros take their clock late through the store's own tree, so its write
    # inputs need hold well after the edge at its port. The write port holds for 200 ps.
    # In release 1.5, make pnr-sta gave every path between units at least +20.7 ps of
    # hold at BC, in the FP32 and in the FP16 build.
    set_output_delay -min -200 -add_delay -clock core_clock [get_ports {o_store_wr_*}]
  }
}
