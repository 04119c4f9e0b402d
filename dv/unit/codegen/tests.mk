# =============================================================================
# tests.mk : code generator unit tests
# =============================================================================

CODEGEN_SOURCES := rtl/common/common.f rtl/codegen/codegen.f \
                   dv/unit/lane/tb_lane_model_pkg.sv dv/unit/codegen/tb_codegen.sv

$(eval $(call verilator_build,codegen,tb_codegen,$(CODEGEN_SOURCES),))
$(eval $(call verilator_run,codegen_lfsr,codegen,41,+test=lfsr +seed=41))
$(eval $(call verilator_run,codegen_memory,codegen,42,+test=memory +seed=42))
$(eval $(call verilator_run,codegen_wrap,codegen,43,+test=wrap +seed=43))
$(eval $(call verilator_run,codegen_save_restore,codegen,44,+test=save_restore +seed=44))
