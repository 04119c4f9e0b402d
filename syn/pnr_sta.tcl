# =============================================================================
# pnr_sta.tcl : slack per corner and area of the routed design
# =============================================================================
# Run by the flow's 'run' target after 'finish', so the flow environment
# names the corners, their Liberty files and the results folder.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set results_dir $::env(RESULTS_DIR)
set report_dir  $::env(REPORTS_DIR)

# The summary is renamed into place at the end, so an older one never
# stands in for a run that stopped.
file delete -force $report_dir/dgn_pnr.txt
set summary [open $report_dir/dgn_pnr.txt.part w]

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
# Slack is taken from the extracted routing only. Without it the run stops
# rather than fall back to estimates.
if {![file exists $results_dir/6_final.spef]} {
  error "dgn_pnr_sta: $results_dir/6_final.spef is missing"
}
set_propagated_clock [all_clocks]
read_spef $results_dir/6_final.spef

# -----------------------------------------------------------------------------
# Unconstrained endpoints
# -----------------------------------------------------------------------------
source $::env(DGN_ROOT)/syn/unconstrained.tcl
dgn_unconstrained $summary $report_dir/dgn_pnr_unconstrained.txt

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check flag} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $flag]
    set total [sta::total_negative_slack -corner $corner $flag]
    puts $summary [format "%s_wns_%s %.1f" $check $corner $worst]
    puts $summary [format "%s_tns_%s %.1f" $check $corner $total]
  }
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} > $report_dir/dgn_pnr_${corner}_setup.txt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} > $report_dir/dgn_pnr_${corner}_hold.txt
}

# -----------------------------------------------------------------------------
# Area
# -----------------------------------------------------------------------------
# Fill cells are left out, so the utilization is that of the placed logic.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

set cell_area  0.0
set macro_area 0.0
set macros     0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
    incr macros
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more connections and no wire was left unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set connections [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$connections >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $summary "unrouted_nets $unrouted"

puts $summary [format "core_area_um2 %.1f" $core_area]
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "macro_area_um2 %.1f" $macro_area]
puts $summary "macro_count $macros"
puts $summary [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

close $summary
file rename -force $report_dir/dgn_pnr.txt.part $report_dir/dgn_pnr.txt
puts "dgn_pnr_sta: summary in $report_dir/dgn_pnr.txt"
