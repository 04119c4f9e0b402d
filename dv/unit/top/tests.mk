# =============================================================================
# tests.mk : tests of the top-level blocks outside the units
# =============================================================================

CODEMEM_ARB_TB := rtl/common/common.f rtl/top/dgn_codemem_arb.sv dv/common/dgn_tb_pkg.sv \
                  dv/common/dgn_tb_watchdog.sv dv/unit/top/tb_codemem_arb.sv

$(eval $(call verilator_test,codemem_arb,tb_codemem_arb,$(CODEMEM_ARB_TB),601))
$(eval $(call verilator_run,codemem_arb_no_kill,codemem_arb,602,+acq_kill_percent=0))
