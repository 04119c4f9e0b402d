# =============================================================================
# sta.tcl : setup timing of the synthesized netlist at every corner
# =============================================================================
# Run by the flow's 'run' target, so the flow environment names the corners,
# their Liberty files and the results folder.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The summary is renamed into place at the end, so an older one never
# stands in for a run that stopped.
set report_dir $::env(REPORTS_DIR)
file delete -force $report_dir/dgn_sta.txt
set summary    [open $report_dir/dgn_sta.txt.part w]

# -----------------------------------------------------------------------------
# Unconstrained endpoints
# -----------------------------------------------------------------------------
# Every endpoint must be timed. OpenSTA lists the endpoints that no clocked
# path reaches, with the inputs and outputs that have no delay and the
# registers that have no clock, and returns 1 when it finds none.
source $::env(DGN_ROOT)/syn/unconstrained.tcl
dgn_unconstrained $summary $report_dir/dgn_sta_unconstrained.txt

# -----------------------------------------------------------------------------
# Reset paths
# -----------------------------------------------------------------------------
# Before placement the reset ports drive every register through one
# unbuffered net, so paths from them are left out here. They are timed after
# placement, once the flow has buffered the net.
set resets [get_ports -quiet {i_rst_n i_srst_n}]
if {[llength $resets] > 0} {
  set_false_path -from $resets
}

# -----------------------------------------------------------------------------
# Worst setup path per corner and clock
# -----------------------------------------------------------------------------
proc pin_name {pin} {
  return [get_full_name $pin]
}

puts $summary "# corner clock slack_ps startpoint endpoint"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name  [get_name $clock]
    set paths [find_timing_paths -path_delay max -corner $corner -to $clock \
                 -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts $summary "$corner $name none - -"
      continue
    }
    set path  [lindex $paths 0]
    set slack [sta::format_time [$path slack] 1]
    set start [pin_name [[[$path path] start_path] pin]]
    set end   [pin_name [[$path path] pin]]
    puts $summary "$corner $name $slack $start $end"
    report_checks -path_delay max -corner $corner -to $clock -group_path_count 20 \
      -endpoint_path_count 1 -format end > $report_dir/dgn_sta_${corner}_${name}_ends.txt
    report_checks -path_delay max -corner $corner -to $clock -group_path_count 3 \
      -endpoint_path_count 1 -fields {fanout cap slew} \
      > $report_dir/dgn_sta_${corner}_${name}_paths.txt
  }
}

# -----------------------------------------------------------------------------
# Port-to-port paths
# -----------------------------------------------------------------------------
# Worst path from an input port into every output, with its delay through
# the design, for the chain budgets of the port constraints
set inputs {}
foreach port [all_inputs] {
  if {[get_property $port name] ni {i_clk i_sclk}} {
    lappend inputs $port
  }
}
set ports [open $report_dir/dgn_sta_ports.txt.part w]
puts $ports "# corner slack_ps delay_ps startpoint endpoint"
foreach corner $::env(CORNERS) {
  set paths {}
  if {[llength $inputs] > 0 && [llength [all_outputs]] > 0} {
    set paths [find_timing_paths -path_delay max -corner $corner -from $inputs \
                 -to [all_outputs] -group_path_count 100000 -endpoint_path_count 1]
  }
  foreach path $paths {
    set end   [$path path]
    set start [$end start_path]
    set delay [expr {[$end arrival] - [$start arrival]}]
    puts $ports [format "%s %s %s %s %s" $corner [sta::format_time [$path slack] 1] \
                   [sta::format_time $delay 1] [pin_name [$start pin]] [pin_name [$end pin]]]
  }
}
close $ports
file rename -force $report_dir/dgn_sta_ports.txt.part $report_dir/dgn_sta_ports.txt

close $summary
file rename -force $report_dir/dgn_sta.txt.part $report_dir/dgn_sta.txt
puts "dgn_sta: summary in $report_dir/dgn_sta.txt"
