# =============================================================================
# unconstrained.tcl : count of untimed endpoints and ports (OpenSTA)
# =============================================================================
# Writes "unconstrained <count>" to the summary channel and the list to a
# report. The count is that of the names OpenSTA lists, and a failed check
# that lists no name stops the run, because it cannot be told from a pass.

proc dgn_unconstrained {summary report} {
  # The body runs at the global level
  with_output_to_variable text {
    set ::dgn_check_clean [check_setup -verbose -unconstrained_endpoints \
                             -no_input_delay -no_output_delay -no_clock]
  }
  set clean $::dgn_check_clean
  set handle [open $report w]
  puts -nonewline $handle $text
  close $handle

  set count 0
  foreach line [split $text "\n"] {
    if {[regexp {^\s+\S} $line]} {
      incr count
    }
  }
  if {$clean != 1 && $count == 0} {
    error "dgn_unconstrained: check_setup failed and listed nothing, see $report"
  }
  if {$clean == 1 && $count != 0} {
    error "dgn_unconstrained: check_setup passed but listed $count names, see $report"
  }
  puts $summary "unconstrained $count"
  if {$count > 0} {
    puts "dgn_unconstrained: $count untimed endpoints or ports, listed in $report"
  }
}
