# =============================================================================
# tests.mk : dgn_host unit tests
# =============================================================================

HOST_SOURCES := rtl/common/common.f rtl/host/host.f dv/common/dgn_tb_watchdog.sv \
                dv/formal/dgn_host_cmdq_check.sv dv/formal/dgn_host_cmdq_bind.sv \
                dv/unit/host/tb_axi_mem.sv dv/unit/host/tb_host.sv
HOST_FLAGS   := $(abspath dv/unit/host/tb_host.vlt)
HOST_TESTS   := registers decode axil_order cmdq control codemem dma_stream \
                dma_alternate dma_full dma_error reset_traffic acq_window irq_sources fe_regs \
                irq_clear_race cmdq_full_pop dma_backpressure axil_backpressure \
                reset_mid_burst axil_half_aw axil_half_w axil_stream

# Default build, then the small and large ends of CHANNELS and STREAMS
$(eval $(call verilator_build,host,tb_host,$(HOST_SOURCES),$(HOST_FLAGS) -GCHANNELS=64 -GSTREAMS=4))
$(foreach t,$(HOST_TESTS),$(eval $(call verilator_run,host_$(t),host,401,+TEST=$(t))))
$(eval $(call verilator_run,host_overrun_clear,host,401,+TEST=overrun_clear))
$(eval $(call verilator_run,host_ring_wrap,host,401,+TEST=ring_wrap))
$(eval $(call verilator_run,host_dma_halt_writeback,host,401,+TEST=dma_halt_writeback))
$(eval $(call verilator_run,host_dma_halt_latency,host,401,+TEST=dma_halt_latency))
$(foreach t,dma_drain dma_drain_halt dma_drain_restart,$(eval $(call verilator_run,host_$(t),host,401,+TEST=$(t))))

$(eval $(call verilator_build,host_small,tb_host,$(HOST_SOURCES),$(HOST_FLAGS) -GCHANNELS=8 -GSTREAMS=1))
$(foreach t,$(HOST_TESTS),$(eval $(call verilator_run,host_small_$(t),host_small,402,+TEST=$(t))))

$(eval $(call verilator_build,host_large,tb_host,$(HOST_SOURCES),$(HOST_FLAGS) -GCHANNELS=128 -GSTREAMS=4))
$(foreach t,registers decode control dma_stream irq_clear_race,$(eval $(call verilator_run,host_large_$(t),host_large,403,+TEST=$(t))))

# Identification registers at the three builds
$(eval $(call verilator_run,host_ident,host,401,+TEST=ident))
$(eval $(call verilator_run,host_small_ident,host_small,402,+TEST=ident))
$(eval $(call verilator_run,host_large_ident,host_large,403,+TEST=ident))

# Record writer alone, with a producer on the acquisition ring
HOST_DMA_SOURCES := rtl/common/common.f rtl/host/host.f dv/common/dgn_tb_watchdog.sv \
                    dv/unit/host/tb_axi_mem.sv dv/unit/host/tb_host_dma.sv

$(eval $(call verilator_build,host_dma,tb_host_dma,$(HOST_DMA_SOURCES),))
$(eval $(call verilator_run,host_dma_acq_stall,host_dma,404,+TEST=acq_stall))
$(eval $(call verilator_run,host_dma_round_robin,host_dma,405,+TEST=round_robin))
$(eval $(call verilator_run,host_dma_acq_cancel,host_dma,406,+TEST=acq_cancel))
