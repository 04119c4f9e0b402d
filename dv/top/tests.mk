# =============================================================================
# tests.mk : top-level Verilator tests of dgn_top
# =============================================================================

TOP_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TOP_ROOT     := $(abspath $(TOP_DIR)/../..)
TOP_BUILD    ?= $(if $(TEST_BUILD_ABS),$(TEST_BUILD_ABS),$(TOP_ROOT)/build/test)
TOP_SEED     ?= 1
VERILATOR    ?= verilator
TOP_WAIVERS  := $(if $(WAIVERS),$(WAIVERS),$(TOP_ROOT)/scripts/verilator_waivers.vlt)
PYTHON3      ?= python3

TOP_CXX_SRC  := $(TOP_ROOT)/dv/top/dgn_tests.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_host.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_axil.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_fe.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_track.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_accuracy.cpp \
                $(TOP_ROOT)/dv/top/dgn_testlib.cpp \
                $(TOP_ROOT)/dv/top/dgn_acq_tests.cpp \
                $(TOP_ROOT)/dv/top/dgn_acq_review.cpp \
                $(TOP_ROOT)/dv/top/dgn_acq_stream.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_cover.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_reset.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_ticks.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_tick_join.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_spec_host.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_spec_track.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_drain.cpp \
                $(TOP_ROOT)/dv/top/dgn_tests_start_checks.cpp \
                $(TOP_ROOT)/dv/top/dgn_bench.cpp \
                $(TOP_ROOT)/dv/top/dgn_env.cpp \
                $(TOP_ROOT)/dv/top/dgn_cover.cpp \
                $(TOP_ROOT)/dv/model/dgn_model.cpp \
                $(TOP_ROOT)/dv/model/dgn_lockloop.cpp \
                $(TOP_ROOT)/dv/model/dgn_signal.cpp \
                $(TOP_ROOT)/dv/model/dgn_acq_model.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_review.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_ident.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_release.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_release_fixes.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_half_cross.cpp
TOP_CXX_SRC  += $(TOP_ROOT)/dv/top/dgn_tests_sync_once.cpp
TOP_CXX_HDR  := $(wildcard $(TOP_ROOT)/dv/top/*.h $(TOP_ROOT)/dv/model/*.h)
# Cross-unit and bus assertions and the command queue checker, bound into
# every top-level build
TOP_SV_CHECK := $(TOP_ROOT)/dv/top/dgn_top_check.sv \
                $(TOP_ROOT)/dv/top/dgn_top_bind.sv \
                $(TOP_ROOT)/dv/formal/dgn_host_cmdq_check.sv \
                $(TOP_ROOT)/dv/formal/dgn_host_cmdq_bind.sv
# RTL through the project's file-list expansion when the top Makefile has it,
# so a copy of rtl/ can stand in; a missing list fails the build
ifdef rtl_files
TOP_RTL      := $(call rtl_files,rtl/dgn.f)
else
TOP_RTL      := $(shell python3 $(TOP_ROOT)/scripts/flist.py --root $(TOP_ROOT)/rtl rtl/dgn.f || echo __file_list_error__)
endif

# Builds, shared by the tests: the default and both ends of every parameter.
# Mutant rows set VERILATOR_CXXOPT=-O0, which their short runs repay in
# compile time; make test keeps -O2. A build of 16 channels, two streams and
# FFT_MAX 4,096 took about 13% less processor time a clock than the default
# build (8 channels and one stream 28%), so the tests that could run on it
# would have saved less than its compile of about 245 s, and they stay on the
# default build.
TOP_CXXOPT      := $(or $(VERILATOR_CXXOPT),-O2)
# The two corner builds run only short tests, so they are not optimized
TOP_CXXOPT_default := $(TOP_CXXOPT)
TOP_CXXOPT_min     := -O0
TOP_CXXOPT_max     := -O0
TOP_CFG_default :=
TOP_CFG_min     := CHANNELS=8 STREAMS=1 SAMPLE_BITS=2 FFT_MAX=1024
TOP_CFG_max     := CHANNELS=128 STREAMS=4 SAMPLE_BITS=4 FFT_MAX=8192

# Tests of the default set, within about five minutes on eight cores
TOP_TESTS := regs gps_l1 multi tick_all epoch_swap nco_write abort_dma \
             overrun oversub r2 r6_light r6_heavy r7 r10 core_reset sample_reset \
             ring_errors corner pair_codes rf_sums dll_sweep \
             index cmdq_full axil_order axil_split s2 blank_rf blank_edge hist pps backlog
TOP_TESTS += pps_playback start_ticks_off
# Next tick of a channel at START, at tick enable, at a period write and at a
# stream's second run, and the secondary index of measurement records
TOP_TESTS += tick_start_block tick_start_before_n0 tick_reenable tick_enable_waiting tick_enable_late \
             tick_period_write tick_stream_restart tick_sec_sync
TOP_TESTS += acq_rate acq_gps acq_codes acq_half acq_handover acq_s5 acq_track acq_dma acq_errors \
             acq_resets acq_regs acq_r3 acq_r4 acq_evict acq_overrun acq_dwell_streamed
# Review cases without a test of their own elsewhere
TOP_TESTS += review_s6 review_half_rate
# Tests aimed at the cover points
TOP_TESTS += cmd_states
TOP_TESTS += boc_codes sym_ring acq_ring_error acq_cand_full
# Host-side rules of the specification: ring registers, interrupts, address
# map, CONFIGURE checks and stream fields
TOP_TESTS += ring_regs ring_halt_wb marker_irq irq_status map configure_checks stream_freeze
# Rules of the tracking and acquisition sections against the specification's
# own arithmetic and limits
TOP_TESTS += spec_cfg_limits spec_start spec_prompt spec_lock spec_loop spec_nco spec_acq_checks
TOP_TESTS += ring_drain
# START code positions against the configured code
TOP_TESTS += start_checks
# Pull-in, sync and loss of lock, each run shared by tests of one stream
TOP_TESTS += lol_fade_step_pilot r5_r9_sync_pending_pilot_half
# Longer runs, outside the default set
TOP_TESTS_LONG := r1 capacity rf_live
TOP_TESTS_LONG += acq_s5_live
# The first two windows of the pooled accuracy run at 4.092 Msps through the
# RTL: seeds 1000 and 1001, 1,500 ms each, records and readbacks checked word
# for word against the model
TOP_TESTS_LONG += accuracy
# Runs whose checks need several ticks, which come at least 524,288 instants
# apart: six for the markers of tick5, three in the pulses of blank, and
# five for the secondary sync of the BOC pair test pair_boc after its pull-in
TOP_TESTS_LONG += tick5 blank pair_boc
# A streamed search of 68 block durations at the live rate and its timing
# against the blocks captured. Its streamed dwells are checked in make test
# by acq_dwell_streamed.
TOP_TESTS_LONG += acq_stream

TESTS      += $(addprefix top_,$(TOP_TESTS)) top_corner_min top_corner_max top_hist_min top_map_min model_selftest
TESTS      += model_accuracy model_accuracy_pll model_accuracy_dll
TESTS      += top_acq_fft1024
TESTS_LONG += $(addprefix top_,$(TOP_TESTS_LONG))

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Each model carries the coverage flags of the top Makefile (COV_FLAGS) and
# each run its coverage plusargs (COV_PLUSARGS), so make test is the
# coverage run. Each model is compiled under the job server of the calling
# make, with the Verilator run-time objects shared between models. Constructors and initial
# blocks run once, so their files are compiled without optimization. The
# run-time objects are compiled at -O3, as in the unit models (see the
# top-level Makefile).
define TOP_BUILD_RULE
$(TOP_BUILD)/top_$(1)/Vdgn_top: $(TOP_CXX_SRC) $(TOP_CXX_HDR) $(TOP_RTL) $(TOP_SV_CHECK) \
                                $(filter %.vlt,$(COV_FLAGS))
	+@$(PYTHON3) $(TOP_ROOT)/scripts/verilate.py --runtime $(TOP_BUILD)/runtime --jobs 2 \
	  --make OPT_FAST=$(TOP_CXXOPT_$(1)) --make OPT_SLOW=-O0 --make OPT_GLOBAL=-O3 \
	  --mdir $(TOP_BUILD)/top_$(1)/obj --log $(TOP_BUILD)/top_$(1)/build.log -- \
	  $(VERILATOR) --cc --exe -O2 --assert $(COV_FLAGS) \
	  --x-assign unique --x-initial unique -Wall $(TOP_WAIVERS) \
	  --top-module dgn_top $(TOP_RTL) $(TOP_SV_CHECK) \
	  $(addprefix -G,$(TOP_CFG_$(1))) \
	  -CFLAGS "-std=c++17 -I$(TOP_ROOT)/dv/top -I$(TOP_ROOT)/dv/model $(addprefix -DDGN_,$(TOP_CFG_$(1)))" \
	  -o ../Vdgn_top $(TOP_CXX_SRC)
	@touch $$@
endef
$(foreach c,default min max,$(eval $(call TOP_BUILD_RULE,$(c))))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# TOP_PLUSARGS passes checker options, for example +step=<channel> or
# +trace=<channel> when a failure is being narrowed down
TOP_PLUSARGS ?=
TOP_RUN_ARGS = +seed=$(TOP_SEED) +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 $(TOP_PLUSARGS) $(COV_PLUSARGS)

# Recipes run under -e, so the exit code is caught in the same list and the
# tail of a failing log is shown too
define TOP_TEST_RULE
.PHONY: build.top_$(1) test.top_$(1)
build.top_$(1): $(TOP_BUILD)/top_$(2)/Vdgn_top
test.top_$(1): $(TOP_BUILD)/top_$(2)/Vdgn_top
	@mkdir -p $(TOP_BUILD)/logs
	@$(TOP_BUILD)/top_$(2)/Vdgn_top +test=$(3) $(TOP_RUN_ARGS) $(4) > $(TOP_BUILD)/logs/top_$(1).log 2>&1 \
	  && rc=0 || rc=$$$$?; tail -5 $(TOP_BUILD)/logs/top_$(1).log; \
	  if [ $$$$rc -eq 77 ]; then exit 77; fi; \
	  grep -q '^PASS' $(TOP_BUILD)/logs/top_$(1).log && [ $$$$rc -eq 0 ]
endef
$(foreach t,$(TOP_TESTS) $(TOP_TESTS_LONG),$(eval $(call TOP_TEST_RULE,$(t),default,$(t))))
$(eval $(call TOP_TEST_RULE,corner_min,min,corner))
$(eval $(call TOP_TEST_RULE,corner_max,max,corner))
$(eval $(call TOP_TEST_RULE,hist_min,min,hist))
$(eval $(call TOP_TEST_RULE,map_min,min,map))
$(eval $(call TOP_TEST_RULE,acq_fft1024,min,acq_small))

# Power-up, reset and initial state. The idle checks compare eight initial
# states from the run's own seed at one clock phase, so they run without
# synchronizer jitter. The other runs add it, and each power-up run covers
# every release order and clock ratio from one initial-state seed. The sweep
# repeats them with further seeds, outside make test.
TOP_RESET_TESTS         := reset_core_traffic reset_sample_traffic reset_burst
TOP_POWERUP_SEEDS       := 1 2 3 4
TOP_POWERUP_SWEEP_SEEDS := $(shell seq 5 40)
TOP_POWERUP_SWEEP_BASES := 9 17 25 33
TOP_RESET_SWEEP_SEEDS   := 2 3 4 5
$(eval $(call TOP_TEST_RULE,powerup_idle,default,powerup_idle))
$(foreach t,$(TOP_RESET_TESTS),$(eval $(call TOP_TEST_RULE,$(t),default,$(t),+dgn_sync_jitter)))
$(foreach n,$(TOP_POWERUP_SEEDS) $(TOP_POWERUP_SWEEP_SEEDS),$(eval $(call \
  TOP_TEST_RULE,powerup_track_s$(n),default,powerup_track,+verilator+seed+$(n) +dgn_sync_jitter)))
$(foreach n,$(TOP_POWERUP_SWEEP_BASES),$(eval $(call \
  TOP_TEST_RULE,powerup_idle_s$(n),default,powerup_idle,+verilator+seed+$(n))))
$(foreach t,$(TOP_RESET_TESTS),$(foreach n,$(TOP_RESET_SWEEP_SEEDS),$(eval $(call \
  TOP_TEST_RULE,$(t)_s$(n),default,$(t),+verilator+seed+$(n) +seed=$(n) +dgn_sync_jitter))))
TESTS += top_powerup_idle $(addprefix top_,$(TOP_RESET_TESTS)) $(addprefix top_powerup_track_s,$(TOP_POWERUP_SEEDS))
TESTS_POWERUP_SWEEP := $(addprefix top_powerup_track_s,$(TOP_POWERUP_SWEEP_SEEDS)) \
                       $(addprefix top_powerup_idle_s,$(TOP_POWERUP_SWEEP_BASES)) \
                       $(foreach t,$(TOP_RESET_TESTS),$(addprefix top_$(t)_s,$(TOP_RESET_SWEEP_SEEDS)))

.PHONY: test-powerup-sweep
test-powerup-sweep:
	@RTL_ROOT=$(RTL_ROOT_ABS) TEST_BUILD=$(TEST_BUILD_ABS) \
	    dv/run_tests.sh -j $(JOBS) -t $(TEST_TIMEOUT) -l $(RUN_LOGS)/powerup_sweep \
	    -k dv/known_issues.txt $(TESTS_POWERUP_SWEEP)

# Runs for the mutant rows of the AXI4 assertions only, never part of make
# test. The test memory's own bus checks are off, so a fault that both would
# report reaches the bound assertion in dgn_top_check first.
TOP_TESTS_AXI_UNCHECKED := backlog
$(foreach t,$(TOP_TESTS_AXI_UNCHECKED),$(eval $(call TOP_TEST_RULE,$(t)_axi_unchecked,default,$(t),+axi_checks=0)))

# -----------------------------------------------------------------------------
# Model self-test, no RTL
# -----------------------------------------------------------------------------
$(TOP_BUILD)/model/dgn_model_test: $(TOP_ROOT)/dv/model/dgn_model_test.cpp $(TOP_ROOT)/dv/model/dgn_model.cpp \
                                   $(TOP_ROOT)/dv/model/dgn_lockloop.cpp $(TOP_ROOT)/dv/model/dgn_signal.cpp \
                                   $(wildcard $(TOP_ROOT)/dv/model/*.h)
	@mkdir -p $(dir $@)
	$(CXX) -O2 -std=c++17 -Wall -o $@ $(filter %.cpp,$^)

.PHONY: build.model_selftest test.model_selftest
build.model_selftest: $(TOP_BUILD)/model/dgn_model_test
test.model_selftest: $(TOP_BUILD)/model/dgn_model_test
	@$< > $(TOP_BUILD)/model/selftest.log 2>&1; rc=$$?; tail -20 $(TOP_BUILD)/model/selftest.log; \
	  grep -q '^PASS' $(TOP_BUILD)/model/selftest.log && [ $$rc -eq 0 ]

# Accuracy target on the bit-exact model: 35 dB-Hz, 10 Hz PLL, 1 Hz DLL, 1 ms,
# 500 updates. model_accuracy checks the window count and the code bias,
# model_accuracy_pll and model_accuracy_dll the two jitters.
define MODEL_ACCURACY_RULE
.PHONY: build.model_accuracy$(1) test.model_accuracy$(1)
build.model_accuracy$(1): $(TOP_BUILD)/model/dgn_model_test
test.model_accuracy$(1): $(TOP_BUILD)/model/dgn_model_test
	@$$< --accuracy$(2) > $(TOP_BUILD)/model/accuracy$(1).log 2>&1; rc=$$$$?; \
	  tail -12 $(TOP_BUILD)/model/accuracy$(1).log; \
	  grep -q '^PASS' $(TOP_BUILD)/model/accuracy$(1).log && [ $$$$rc -eq 0 ]
endef
$(eval $(call MODEL_ACCURACY_RULE,,))
$(eval $(call MODEL_ACCURACY_RULE,_pll,-pll))
$(eval $(call MODEL_ACCURACY_RULE,_dll,-dll))

# Pooled figures of the target, outside make test: windows of fresh seeds on
# three processes, 30 at a time, until each jitter has a standard error
# below 5% or 300 windows have run
ACC_PROCS ?= 3
ACC_POOLED := "4.092 Msps" 4.092e6 1000 512 1000 300 \
              "16.368 Msps" 16.368e6 1000 512 2000 300
.PHONY: accuracy-pooled
accuracy-pooled: $(TOP_BUILD)/model/dgn_model_test
	@$< --pooled $(ACC_POOLED) $(ACC_PROCS) > $(TOP_BUILD)/model/pooled.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/model/pooled.log; grep -q '^PASS' $(TOP_BUILD)/model/pooled.log && [ $$rc -eq 0 ]

# Code bias against Doppler, sample rate and spacing, with 4.1 Msps as a rate
# that is no multiple of the chip rate
ACC_SWEEP := "4.092 Msps" 4.092e6 0 512 1000 12 "4.092 Msps" 4.092e6 500 512 1000 12 \
             "4.092 Msps" 4.092e6 1000 512 1000 12 "4.092 Msps" 4.092e6 3000 512 1000 12 \
             "4.092 Msps" 4.092e6 1000 256 1000 12 "4.1 Msps" 4.1e6 1000 512 1000 12 \
             "16.368 Msps" 16.368e6 0 512 2000 6 "16.368 Msps" 16.368e6 3000 512 2000 6
.PHONY: accuracy-sweep
accuracy-sweep: $(TOP_BUILD)/model/dgn_model_test
	@$< --sweep $(ACC_SWEEP) $(ACC_PROCS) > $(TOP_BUILD)/model/sweep.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/model/sweep.log; grep -q '^PASS' $(TOP_BUILD)/model/sweep.log && [ $$rc -eq 0 ]

# -----------------------------------------------------------------------------
# Identification registers at the default build and both corners
# -----------------------------------------------------------------------------
$(eval $(call TOP_TEST_RULE,ident,default,ident))
$(eval $(call TOP_TEST_RULE,ident_min,min,ident))
$(eval $(call TOP_TEST_RULE,ident_max,max,ident))
TESTS += top_ident top_ident_min top_ident_max

# Pooled figures at every condition of the sweep, outside make test, with
# ACC_SWEEP_WINDOWS windows each. 120 windows bring the DLL jitter's standard
# error to about 4%, so each figure decides against the 25% band.
ACC_SWEEP_WINDOWS ?= 120
ACC_SWEEP_POOLED := "4.092 Msps" 4.092e6 0 512 1000 $(ACC_SWEEP_WINDOWS) \
                    "4.092 Msps" 4.092e6 500 512 1000 $(ACC_SWEEP_WINDOWS) \
                    "4.092 Msps" 4.092e6 1000 512 1000 $(ACC_SWEEP_WINDOWS) \
                    "4.092 Msps" 4.092e6 3000 512 1000 $(ACC_SWEEP_WINDOWS) \
                    "4.092 Msps" 4.092e6 1000 256 1000 $(ACC_SWEEP_WINDOWS) \
                    "4.1 Msps" 4.1e6 1000 512 1000 $(ACC_SWEEP_WINDOWS) \
                    "16.368 Msps" 16.368e6 0 512 2000 $(ACC_SWEEP_WINDOWS) \
                    "16.368 Msps" 16.368e6 3000 512 2000 $(ACC_SWEEP_WINDOWS)
.PHONY: accuracy-sweep-pooled
accuracy-sweep-pooled: $(TOP_BUILD)/model/dgn_model_test
	@$< --sweep $(ACC_SWEEP_POOLED) $(ACC_PROCS) > $(TOP_BUILD)/model/sweep_pooled.log 2>&1; rc=$$?; \
	  cat $(TOP_BUILD)/model/sweep_pooled.log; grep -q '^PASS' $(TOP_BUILD)/model/sweep_pooled.log && [ $$rc -eq 0 ]

# Tests of the tick latch at STOP, the START rate check and the event queue
# behind secondary-code searches
TOP_TESTS_RELEASE := tick_stop_flight start_code_rate evq_search
$(foreach t,$(TOP_TESTS_RELEASE),$(eval $(call TOP_TEST_RULE,$(t),default,$(t))))
TESTS += $(addprefix top_,$(TOP_TESTS_RELEASE))

# Tests of the burst after a halting response, the half-cycle step and the
# START of a channel blocked in the lock unit
TOP_TESTS_FIXES := ring_halt_edge half_step start_held
$(foreach t,$(TOP_TESTS_FIXES),$(eval $(call TOP_TEST_RULE,$(t),default,$(t))))
TESTS += $(addprefix top_,$(TOP_TESTS_FIXES))

# Half-cycle steps whose next dump falls a sample after or before the
# predicted span and in another block, in the default build and in the
# 2-bit build
TOP_TESTS_HALF_CROSS := half_cross_late half_cross_early
$(foreach t,$(TOP_TESTS_HALF_CROSS),$(eval $(call TOP_TEST_RULE,$(t),default,$(t))))
$(foreach t,$(TOP_TESTS_HALF_CROSS),$(eval $(call TOP_TEST_RULE,$(t)_min,min,$(t))))
TESTS += $(addprefix top_,$(TOP_TESTS_HALF_CROSS) $(addsuffix _min,$(TOP_TESTS_HALF_CROSS)))

# Secondary sync correction applied exactly once when an NCO write follows
# the declaration, with and without a block between them that holds no dump,
# and with the correction lost in the pending slot
TOP_TESTS_SYNC_ONCE := sync_once_gap sync_once_nogap sync_once_lost
$(foreach t,$(TOP_TESTS_SYNC_ONCE),$(eval $(call TOP_TEST_RULE,$(t),default,$(t))))
TESTS += $(addprefix top_,$(TOP_TESTS_SYNC_ONCE))
