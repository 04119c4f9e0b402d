# =============================================================================
# tests.mk : scheduler unit tests
# =============================================================================

SCHED_SOURCES := rtl/common/common.f rtl/sched/sched.f dv/common/dgn_tb_pkg.sv \
                 dv/common/dgn_tb_watchdog.sv dv/formal/dgn_sched_check.sv \
                 dv/formal/dgn_sched_bind.sv dv/unit/sched/tb_sched.sv

$(eval $(call verilator_build,sched,tb_sched,$(SCHED_SOURCES),-GCHANNELS=64 -GSTREAMS=4))
$(eval $(call verilator_run,sched_r2_one,sched,301,+TEST=r2_one))
$(eval $(call verilator_run,sched_r2_two,sched,302,+TEST=r2_two))
$(eval $(call verilator_run,sched_r7,sched,303,+TEST=r7))
$(eval $(call verilator_run,sched_interlock,sched,304,+TEST=interlock))
$(eval $(call verilator_run,sched_overrun,sched,305,+TEST=overrun))
$(eval $(call verilator_run,sched_commands,sched,306,+TEST=commands))
$(eval $(call verilator_run,sched_full_load,sched,307,+TEST=full_load +SPAN=654720))
$(eval $(call verilator_run,sched_round_robin,sched,308,+TEST=round_robin))
$(eval $(call verilator_run,sched_oldest_first,sched,310,+TEST=oldest_first))
$(eval $(call verilator_run,sched_err_wait,sched,309,+TEST=err_wait))
$(eval $(call verilator_run,sched_start_checks,sched,314,+TEST=start_checks))
$(eval $(call verilator_run,sched_start_tick,sched,315,+TEST=start_tick))
$(eval $(call verilator_run,sched_tick_ahead,sched,316,+TEST=tick_ahead))
$(eval $(call verilator_run,sched_tick_stream_start,sched,317,+TEST=tick_stream_start))
$(eval $(call verilator_run,sched_tick_enable,sched,318,+TEST=tick_enable))
$(eval $(call verilator_run,sched_tick_restart,sched,319,+TEST=tick_restart))
$(eval $(call verilator_run,sched_phase_step,sched,320,+TEST=phase_step))
$(eval $(call verilator_run,sched_sync_report,sched,321,+TEST=sync_report))

$(eval $(call verilator_build,sched_small,tb_sched,$(SCHED_SOURCES),-GCHANNELS=8 -GSTREAMS=1))
$(eval $(call verilator_run,sched_small_r2_two,sched_small,311,+TEST=r2_two))
$(eval $(call verilator_run,sched_small_r7,sched_small,312,+TEST=r7))
$(eval $(call verilator_run,sched_small_commands,sched_small,313,+TEST=commands))
$(eval $(call verilator_run,sched_small_sync_report,sched_small,322,+TEST=sync_report))
