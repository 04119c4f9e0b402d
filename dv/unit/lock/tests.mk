# =============================================================================
# tests.mk : dgn_lock unit tests
# =============================================================================

LOCK_SOURCES := rtl/common/common.f rtl/lock/lock.f dv/common/dgn_tb_pkg.sv \
                dv/common/dgn_tb_watchdog.sv dv/unit/lock/tb_lock_model_pkg.sv \
                dv/unit/lock/tb_lock.sv

$(eval $(call verilator_build,lock,tb_lock,$(LOCK_SOURCES),))
$(eval $(call verilator_run,lock_pli,lock,301,+TEST=pli))
$(eval $(call verilator_run,lock_cn0,lock,302,+TEST=cn0))
$(eval $(call verilator_run,lock_bitsync,lock,303,+TEST=bitsync))
$(eval $(call verilator_run,lock_secsync_long,lock,304,+TEST=secsync_long))
$(eval $(call verilator_run,lock_secsync_short,lock,305,+TEST=secsync_short))
$(eval $(call verilator_run,lock_slip,lock,306,+TEST=slip))
$(eval $(call verilator_run,lock_symbols,lock,307,+TEST=symbols))
$(eval $(call verilator_run,lock_mix,lock,308,+TEST=mix))
$(eval $(call verilator_run,lock_rate,lock,309,+TEST=rate))
$(eval $(call verilator_run,lock_reset,lock,310,+TEST=reset))
$(eval $(call verilator_run,lock_search_load,lock,311,+TEST=search_load))
$(eval $(call verilator_run,lock_regen,lock,312,+TEST=regen))
$(eval $(call verilator_run,lock_lol,lock,313,+TEST=lol))
$(eval $(call verilator_run,lock_secsync_index,lock,314,+TEST=secsync_index))
$(eval $(call verilator_run,lock_recount,lock,315,+TEST=recount))
$(eval $(call verilator_run,lock_defer,lock,317,+TEST=defer))
$(eval $(call verilator_run,lock_tick_index,lock,318,+TEST=tick_index))
$(eval $(call verilator_run,lock_blocked_start,lock,319,+TEST=blocked_start))
$(eval $(call verilator_run,lock_report_applied,lock,320,+TEST=report_applied))
$(eval $(call verilator_run,lock_report_lost,lock,323,+TEST=report_lost))
$(eval $(call verilator_run,lock_report_block,lock,324,+TEST=report_block))
$(eval $(call verilator_run,lock_report_other,lock,321,+TEST=report_other))
$(eval $(call verilator_run,lock_report_race,lock,322,+TEST=report_race))

$(eval $(call verilator_build,lock_ch16,tb_lock,$(LOCK_SOURCES),-GCHANNELS=16))
$(eval $(call verilator_run,lock_held_full,lock_ch16,316,+TEST=held_full))
