# =============================================================================
# tests.mk : dgn_timebase unit tests
# =============================================================================

TIMEBASE_SOURCES := rtl/common/common.f rtl/timebase/timebase.f dv/common/dgn_tb_pkg.sv \
                    dv/common/dgn_tb_watchdog.sv dv/unit/timebase/tb_timebase.sv

$(eval $(call verilator_build,timebase,tb_timebase,$(TIMEBASE_SOURCES),))
$(eval $(call verilator_run,timebase_ticks,timebase,401,+TEST=ticks))
$(eval $(call verilator_run,timebase_lags,timebase,402,+TEST=lags))
$(eval $(call verilator_run,timebase_late_start,timebase,403,+TEST=late_start))
$(eval $(call verilator_run,timebase_stop,timebase,404,+TEST=stop))
$(eval $(call verilator_run,timebase_stop_in_flight,timebase,413,+TEST=stop_in_flight))
$(eval $(call verilator_run,timebase_stream,timebase,405,+TEST=stream))
$(eval $(call verilator_run,timebase_fifth,timebase,406,+TEST=fifth))
$(eval $(call verilator_run,timebase_random,timebase,407,+TEST=random))
$(eval $(call verilator_run,timebase_reset,timebase,409,+TEST=reset))
$(eval $(call verilator_run,timebase_first_channel,timebase,411,+TEST=first_channel))
$(eval $(call verilator_run,timebase_stream_bound,timebase,412,+TEST=stream_bound))
$(eval $(call verilator_run,timebase_skipped_tick,timebase,414,+TEST=skipped_tick))
$(eval $(call verilator_run,timebase_period_taken,timebase,415,+TEST=period_taken))
$(eval $(call verilator_run,timebase_enable_again,timebase,416,+TEST=enable_again))

$(eval $(call verilator_build,timebase_wide,tb_timebase,$(TIMEBASE_SOURCES),-GCHANNELS=128 -GSTREAMS=4))
$(eval $(call verilator_run,timebase_random_wide,timebase_wide,408,+TEST=random))

# 1PPS generator with the front end that supplies its indices
PPS_SOURCES := rtl/common/common.f rtl/fe/fe.f rtl/timebase/timebase.f dv/unit/timebase/tb_pps.sv

$(eval $(call verilator_test,timebase_pps,tb_pps,$(PPS_SOURCES),410))
