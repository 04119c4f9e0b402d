# =============================================================================
# tests.mk : dgn_fe unit tests
# =============================================================================

FE_SOURCES := rtl/common/common.f rtl/fe/fe.f dv/unit/fe/tb_fe.sv

$(eval $(call verilator_build,fe,tb_fe,$(FE_SOURCES),))
$(eval $(call verilator_run,fe_playback,fe,21,+TEST=playback))
$(eval $(call verilator_run,fe_rf,fe,22,+TEST=rf))
$(eval $(call verilator_run,fe_reset_pairs,fe,28,+TEST=reset_pairs))

$(eval $(call verilator_build,fe_sb2,tb_fe,$(FE_SOURCES),-GSAMPLE_BITS=2))
$(eval $(call verilator_run,fe_playback_sb2,fe_sb2,23,+TEST=playback))
$(eval $(call verilator_run,fe_blank,fe,24,+TEST=blank))
$(eval $(call verilator_run,fe_hist,fe,25,+TEST=hist))
$(eval $(call verilator_run,fe_hist_sb2,fe_sb2,26,+TEST=hist))

# Constant codes 0 and -1 mixed over whole phase cycles give zero mean levels
$(eval $(call verilator_run,fe_mix_levels,fe,20,+TEST=levels))

# Strobe of every RF instant, first ones after resets, gaps, both stream paths
$(eval $(call verilator_run,fe_strobes,fe,29,+TEST=strobes))
$(eval $(call verilator_run,fe_strobes_sb2,fe_sb2,30,+TEST=strobes))

# Review case S2: live input into the ring with a lane held off
FE_RING_SOURCES := rtl/common/common.f rtl/fe/fe.f rtl/ring/ring.f dv/unit/fe/tb_fe_ring.sv

$(eval $(call verilator_test,fe_ring_s2,tb_fe_ring,$(FE_RING_SOURCES),27))
