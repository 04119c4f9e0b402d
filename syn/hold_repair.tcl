# =============================================================================
# hold_repair.tcl : further hold repair passes after clock tree synthesis
# =============================================================================
# Sourced by the flow after its own repair at clock tree synthesis. One call
# of the repair leaves a port short whose hold budget needs a long chain of
# buffers, such as the 1PPS output held 611 ps after the sample clock edge,
# so the repair is called again for as long as it gains.
#
# A unit with thousands of registered outputs needs more hold buffers than
# the repair's default cap of a fifth of its instances, at which the flow's
# own repair stops with an error. Such a unit skips that repair
# (SKIP_CTS_REPAIR_TIMING) and is repaired here with the cap raised.

set margin $::env(HOLD_SLACK_MARGIN)

if {$::env(SKIP_CTS_REPAIR_TIMING)} {
  repair_timing -setup -setup_margin 0 -repair_tns 100 -verbose
}

for {set pass 1} {$pass <= 8} {incr pass} {
  set before [sta::worst_slack -min]
  if {$before >= $margin} {
    break
  }
  repair_timing -hold -hold_margin $margin -max_buffer_percent 100 -verbose
  detailed_placement
  estimate_parasitics -placement
  set after [sta::worst_slack -min]
  puts [format "hold_repair: pass %d, worst hold slack %.1f -> %.1f ps" $pass $before $after]
  if {$after <= $before} {
    break
  }
}
check_placement -verbose
