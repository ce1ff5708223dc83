# 384 MHz, times in picoseconds
# The same constraints serve the block and, in make pnr, each unit on its own

set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port budgets: a third of the period outside the block, minimum delay for hold
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.33}] -clock core_clock $non_clock_inputs

# An input is driven by a flip-flop whose clock comes through a tree like ours, about
# 250 ps deep at the slow corner. A smaller minimum makes the flow pad every input bit
# that goes straight to a register with that much hold delay. make pnr-sta times the
# unit-to-unit paths with the real trees.
set_input_delay -min [expr {$clk_period * 0.1}] -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.33}] -clock core_clock [all_outputs]
set_output_delay -min 20 -clock core_clock [all_outputs]

# Budgets of a unit laid out on its own. The top's reset flip-flop has no clock tree in
# front of it, so its output can change right after the edge at a unit's clock pin.
if { [info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) ne "ath_rsu" } {
  set_input_delay -min 0 -clock core_clock [get_ports i_rst_n]
  switch -- $::env(DESIGN_NAME) {
    ath_hit_gather {
      # The gather compares its threshold and timeout in the hand-over decision of the same
      # cycle. Both come straight from register-file flip-flops, so they get a tenth of the
      # period in place of a third, and make pnr-sta times the real path.
      set_input_delay -max [expr {$clk_period * 0.1}] -clock core_clock \
        [get_ports {i_threshold* i_timeout*}]
    }
    ath_ingest {
      # The store's macros take their clock late through the store's own tree, so its write
      # inputs need hold well after the edge at its port. The write port holds for 200 ps,
      # and make pnr-sta gives every path between units at least +33.2 ps of hold at BC in
      # the FP32 build and +42.9 ps in the FP16 build. The other outputs keep the block's
      # budget.
      set_output_delay -min -200 -clock core_clock [get_ports {o_store_wr_*}]
    }
  }
}
