# =============================================================================
# tests.mk : dgn_loop unit tests
# =============================================================================

LOOP_SOURCES := rtl/common/common.f rtl/loop/loop.f dv/common/dgn_tb_pkg.sv \
                dv/common/dgn_tb_watchdog.sv dv/unit/loop/tb_loop.sv dv/unit/loop/loop_model.cpp

$(eval $(call verilator_build,loop,tb_loop,$(LOOP_SOURCES),-GCHANNELS=8))
$(eval $(call verilator_run,loop_random,loop,31,+TEST=random))
$(eval $(call verilator_run,loop_throughput,loop,32,+TEST=throughput))
$(eval $(call verilator_run,loop_closed,loop,33,+TEST=closed))
$(eval $(call verilator_run,loop_dll_noise,loop,35,+TEST=dll_noise))
$(eval $(call verilator_run,loop_dll_gain,loop,36,+TEST=dll_gain))
$(eval $(call verilator_run,loop_half,loop,37,+TEST=half))
$(eval $(call verilator_run,loop_half_span,loop,38,+TEST=half_span))

$(eval $(call verilator_build,loop_ch128,tb_loop,$(LOOP_SOURCES),-GCHANNELS=128))
$(eval $(call verilator_run,loop_random_ch128,loop_ch128,34,+TEST=random))

LOCKLOOP_SOURCES := rtl/common/common.f rtl/lock/lock.f rtl/loop/loop.f dv/common/dgn_tb_pkg.sv \
                    dv/common/dgn_tb_watchdog.sv dv/unit/loop/tb_lockloop.sv dv/unit/loop/loop_model.cpp

$(eval $(call verilator_build,lockloop,tb_lockloop,$(LOCKLOOP_SOURCES),))
$(eval $(call verilator_run,lockloop_fade,lockloop,41,+TEST=fade))
$(eval $(call verilator_run,lockloop_doppler,lockloop,42,+TEST=doppler))
