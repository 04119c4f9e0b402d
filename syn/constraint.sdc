# =============================================================================
# constraint.sdc : clocks and port timing for dgn_top and units (ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# Core clock 327.36 MHz (320 x 1.023 MHz), sample clock 81.84 MHz. Both come
# from the receiver TCXO but no phase relation is guaranteed, so every path
# between them is cut and crosses only through the synchronizer wrappers.
# The flow takes the synthesis delay target from the first clk_period
# setting, so the core period keeps that name.
set clk_period    3055
set sample_period 12219

# A unit without a sample clock port gets the core clock alone.
create_clock -name core_clk -period $clk_period [get_ports i_clk]
if {[llength [get_ports -quiet i_sclk]] > 0} {
  create_clock -name sample_clk -period $sample_period [get_ports i_sclk]
  set_clock_groups -asynchronous -group {core_clk} -group {sample_clk}
}

# -----------------------------------------------------------------------------
# Port domains
# -----------------------------------------------------------------------------
# Sample-domain ports are the RF input and its reset, the top's o_pps and,
# on the front end alone, the sample index outputs o_rf_*. Every other port
# belongs to the core clock.
set core_inputs    {}
set sample_inputs  {}
set core_outputs   {}
set sample_outputs {}

foreach port [all_inputs] {
  set name [get_property $port name]
  if {$name in {i_clk i_sclk}} {
    continue
  } elseif {[regexp {^(i_srst_n$|i_rf_)} $name]} {
    lappend sample_inputs $port
  } else {
    lappend core_inputs $port
  }
}

foreach port [all_outputs] {
  if {[regexp {^(o_pps$|o_rf_)} [get_property $port name]]} {
    lappend sample_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# A port whose clock is missing would be left untimed, so the run stops.
if {[llength [get_clocks -quiet sample_clk]] == 0 && \
    [llength $sample_inputs] + [llength $sample_outputs] > 0} {
  error "constraint.sdc: [current_design] has sample-domain ports but no i_sclk"
}

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The top's ports face the board. The external logic takes 40 % of the
# period at most and 5 % at least on inputs, and outputs must be valid 40 %
# of the period before the edge and held 5 % after it.
#
# Every port of a unit is given the time at which its signal arrives, as a
# percentage of its clock's period. The driving unit must deliver by that
# time (output delay of 100 % minus the arrival) and the receiving unit has
# the rest (input delay of the arrival), so every path between two units'
# registers takes at most one period. A path through a unit from port to
# port has the difference between its output's arrival and its input's, and
# the arrivals along every chain of such paths rise to at most 100 %. The
# top level's own gates between units get the differences left between a
# unit's output and the next unit's input.
set io_min 0.05

# Arrival of every port not listed below. A reset reaches the units at 45 %,
# after the board's 40 % and the top's reset tree.
set arrival_default 50
set arrival_reset   45

# Arrivals that differ from the default, by unit and port
set arrival_table {
  dgn_lane {
    o_ev 40  o_ev_valid 55  i_ev_ready 55
    o_wb 40  i_wb_ready 55
    i_rd_valid 55  o_rd_ready 75  i_rd_req_ready 55
  }
  dgn_evq {
    i_ev 40  i_ev_valid 55  o_ev_ready 55
    o_ev 40  o_ev_valid 55  i_ev_ready 75
    o_tick_push 70  o_tick_push_channel 70
  }
  dgn_lock {
    i_ev 40  i_ev_valid 55  o_ev_ready 75
    i_chctl 45  i_chctl_valid 45  o_chctl_ready 70
    i_dump_ready 65  i_tick_ready 75
    o_cm_req 45  o_cm_addr 45  i_cm_rvalid 55  i_cm_rdata 55
  }
  dgn_loop {
    i_chctl 45  i_chctl_valid 45  o_dump_ready 65
  }
  dgn_sched {
    i_cmd 30  o_chctl 45  o_chctl_valid 40  i_chctl_ready 75
    i_next_tick_num 20  i_stream_running 20
    i_wb 40  o_wb_ready 55
    o_err_valid 35  i_err_ready 55
    o_release 45  o_release_valid 45
    i_wblock 40
  }
  dgn_timebase {
    i_tick_push 70  i_tick_push_channel 70
    o_rec_valid 35  i_rec_ready 55  o_tick_ready 75
    i_wblock 40  o_next_tick_num 20
  }
  dgn_host {
    o_cmd 30  o_source 35
    i_tb_rec_valid 35  i_err_rec_valid 35  o_tb_rec_ready 55  o_err_rec_ready 55
    i_acq_rec_cancel 35  o_acq_rec_ready 55
    i_acq_irq_event 80  i_wblock 40
    i_axil_awvalid 40  i_axil_awaddr 40  i_axil_wvalid 40  i_axil_wdata 40
    i_axil_wstrb 40  i_axil_bready 40  i_axil_arvalid 40  i_axil_araddr 40
    i_axil_rready 40  i_axi_awready 40  i_axi_wready 40  i_axi_bvalid 40
    i_axi_bid 40  i_axi_bresp 40
    o_axil_awready 55  o_axil_wready 55  o_axil_arready 55
    o_axi_awvalid 55  o_axi_wvalid 55
    o_axil_bvalid 60  o_axil_bresp 60  o_axil_rvalid 60  o_axil_rdata 60
    o_axil_rresp 60  o_axi_awid 60  o_axi_awaddr 60  o_axi_awlen 60
    o_axi_awsize 60  o_axi_awburst 60  o_axi_awcache 60  o_axi_awprot 60
    o_axi_wdata 60  o_axi_wstrb 60  o_axi_wlast 60  o_axi_bready 60  o_irq 60
  }
  dgn_fe {
    i_rf_valid 40  i_rf_i 40  i_rf_q 40
    i_pb_valid 40  i_pb_i 40  i_pb_q 40
    i_source 35  o_pb_ready 55  o_rf_write 55
    o_stream_running 20
  }
  dgn_ring {
    o_rd_valid 55  o_rd_req_ready 55  i_rd_ready 75
    o_acq_valid 55  o_acq_req_ready 55
    i_release 55  i_release_valid 55  o_wblock 40
  }
  dgn_codemem {
    i_aux_req 55  i_aux_addr 55  o_aux_rvalid 45  o_aux_rdata 45
  }
  dgn_acq_in {
    i_job 40  i_kill 40  i_dwells 40  i_search_issued 40  i_verify_mark_room 55
    o_verify_mark_valid 70  o_verify_mark_sidx 60  i_wblock 40
    o_fwd_req_ready 60  o_fwd_valid 55  i_fwd_req_valid 55  i_fwd_ready 55
    o_hold_valid 45  o_hold_stream 45  o_hold_block 45
    o_cm_req 45  o_cm_addr 45  i_cm_rvalid 55  i_cm_rdata 55
    i_ring_req_ready 55  i_ring_valid 55
  }
  dgn_det {
    i_job 40  i_kill 40
    i_pass_valid 55  i_pass_desc 40  i_pass_first 40  i_cand_ready 55
    o_pass_ready 60  o_cand_valid 60  o_rec_valid 60  o_idle 70
    i_rec_ready 85
  }
  dgn_codemem_arb {
    i_lock_req 45  i_lock_addr 45  i_acq_req 45  i_acq_addr 45
    o_aux_req 55  o_aux_addr 55  i_aux_rvalid 45  i_aux_rdata 45
    o_lock_rvalid 55  o_lock_rdata 55  o_acq_rvalid 55  o_acq_rdata 55
  }
  dgn_acq_regs {
    i_wblock 40  i_det_idle 70  i_engine_done 75  o_job 40  o_kill 40
    o_job_end 80  o_irq_event 80  i_err_ready 85
  }
  dgn_pps {
    i_rf_write 55
  }
  dgn_fft {
    i_job 40  i_kill 40  i_fwd_req_ready 60  i_cand_valid 60  i_pass_ready 60
    o_search_issued 40  o_pass_desc 40  o_pass_first 40  o_pass_valid 55
    o_fwd_req_valid 55  o_fwd_ready 55  o_cand_ready 55  o_done 75
  }
}

# Reference clock pin of every clock, and the period of every port
proc dgn_reference {clock} {
  if {[current_design] eq "dgn_top"} {
    return {}
  }
  set pins [all_registers -edge_triggered -clock $clock -clock_pins]
  if {[llength $pins] == 0} {
    error "constraint.sdc: [current_design] has ports on $clock but no register on it"
  }
  return [list -reference_pin [lindex $pins 0]]
}

# Port arrivals of this design, as percent of the period
set design   [current_design]
set arrivals {}
if {$design ne "dgn_top" && [dict exists $arrival_table $design]} {
  set arrivals [dict get $arrival_table $design]
}
set named {}
foreach port [concat [all_inputs] [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_property $port name] {} base
  dict set named $base 1
}
foreach base [dict keys $arrivals] {
  if {![dict exists $named $base]} {
    error "constraint.sdc: $design has no port $base for its arrival"
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The ports of a unit face other units on the same clock tree, so their
# delays are taken from the clock at one of the unit's own registers. Taken
# from the clock at the port, every input would carry the whole insertion
# delay of the unit's tree as a hold requirement once the clock is
# propagated. The top's ports face the board and keep the clock at the port.
# Before clock tree synthesis both references are the ideal edge.
# Ports are grouped by arrival, so each budget is one command.
foreach {clock period inputs outputs} [list \
    core_clk   $clk_period    $core_inputs   $core_outputs \
    sample_clk $sample_period $sample_inputs $sample_outputs] {
  if {[llength $inputs] + [llength $outputs] == 0} {
    continue
  }
  set reference [dgn_reference $clock]
  foreach {direction ports} [list input $inputs output $outputs] {
    set groups {}
    foreach port $ports {
      regsub {\[[0-9]+\]$} [get_property $port name] {} base
      if {$design eq "dgn_top"} {
        set arrival [expr {$direction eq "input" ? 40 : 60}]
      } elseif {[dict exists $arrivals $base]} {
        set arrival [dict get $arrivals $base]
      } elseif {$base in {i_rst_n i_srst_n}} {
        set arrival $arrival_reset
      } else {
        set arrival $arrival_default
      }
      dict lappend groups $arrival $port
    }
    dict for {arrival group} $groups {
      if {$direction eq "input"} {
        set_input_delay  -clock $clock -max [expr {$period * $arrival / 100.0}] {*}$reference $group
        set_input_delay  -clock $clock -min [expr {$period * $io_min}] {*}$reference $group
      } else {
        set_output_delay -clock $clock -max [expr {$period * (100 - $arrival) / 100.0}] {*}$reference $group
        set_output_delay -clock $clock -min [expr {-$period * $io_min}] {*}$reference $group
      }
    }
  }
}
