# =============================================================================
# tests.mk : correlator lane unit tests
# =============================================================================

LANE_SOURCES := rtl/common/common.f rtl/codegen/codegen.f rtl/lane/lane.f \
                dv/unit/lane/tb_lane_model_pkg.sv dv/unit/lane/tb_lane.sv

$(eval $(call verilator_build,lane,tb_lane,$(LANE_SOURCES),))
$(eval $(call verilator_run,lane_nco_swap,lane,31,+test=nco_swap +seed=31))
$(eval $(call verilator_run,lane_epoch_edge,lane,32,+test=epoch_edge +seed=32))
$(eval $(call verilator_run,lane_dump_sweep,lane,33,+test=dump_sweep +seed=33))
$(eval $(call verilator_run,lane_back2back,lane,34,+test=back2back +seed=34))
$(eval $(call verilator_run,lane_gold_ca,lane,35,+test=gold_ca +seed=35))
$(eval $(call verilator_run,lane_boc,lane,36,+test=boc +seed=36))
$(eval $(call verilator_run,lane_pair,lane,37,+test=pair +seed=37))
$(eval $(call verilator_run,lane_stale,lane,38,+test=stale +seed=38))
$(eval $(call verilator_run,lane_tick_sweep,lane,39,+test=tick_sweep +seed=39))
$(eval $(call verilator_run,lane_reset,lane,40,+test=reset +seed=40))
$(eval $(call verilator_run,lane_event_stall,lane,45,+test=event_stall +seed=45))
$(eval $(call verilator_run,lane_levels,lane,46,+test=levels +seed=46))

EVQ_SOURCES := rtl/common/common.f rtl/lane/evq.f dv/unit/lane/tb_evq.sv

$(eval $(call verilator_test,lane_evq,tb_evq,$(EVQ_SOURCES),51))
