# =============================================================================
# Makefile : lint, elaboration, tests, mutants and the ASAP7 flow
# =============================================================================

SHELL         := bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := help

PYTHON        ?= python3
VERILATOR     ?= verilator
SLANG         ?= slang
YOSYS         ?= yosys
VERIBLE_FMT   ?= verible-verilog-format

BUILD         ?= build
TEST_BUILD    ?= $(BUILD)/test
RTL_ROOT      ?= rtl
JOBS          ?= $(shell nproc)
TEST_TIMEOUT  ?= 1200
TEST_TIMEOUT_LONG ?= 7200
TOP           := dgn_top

RTL_ROOT_ABS  := $(abspath $(RTL_ROOT))
TEST_BUILD_ABS = $(abspath $(TEST_BUILD))
WAIVERS       := $(abspath scripts/verilator_waivers.vlt)

# -----------------------------------------------------------------------------
# Shipped builds
# -----------------------------------------------------------------------------
# The default build and both ends of every parameter, one changed at a time
BUILDS              := default ch8 ch128 st1 sb2 fft1024
PARAMS.default      := CHANNELS=64  STREAMS=4 SAMPLE_BITS=4 FFT_MAX=8192
PARAMS.ch8          := CHANNELS=8   STREAMS=4 SAMPLE_BITS=4 FFT_MAX=8192
PARAMS.ch128        := CHANNELS=128 STREAMS=4 SAMPLE_BITS=4 FFT_MAX=8192
PARAMS.st1          := CHANNELS=64  STREAMS=1 SAMPLE_BITS=4 FFT_MAX=8192
PARAMS.sb2          := CHANNELS=64  STREAMS=4 SAMPLE_BITS=2 FFT_MAX=8192
PARAMS.fft1024      := CHANNELS=64  STREAMS=4 SAMPLE_BITS=4 FFT_MAX=1024

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Paths under rtl/ resolve through RTL_ROOT, so a test can run on a copy.
# A missing list or file leaves a word that makes the tool fail.
rtl_files = $(shell $(PYTHON) scripts/flist.py --root $(RTL_ROOT_ABS) $(1) \
                || echo __file_list_error__)
rtl_path  = $(if $(filter rtl/%,$(1)),$(RTL_ROOT_ABS)/$(patsubst rtl/%,%,$(1)),$(abspath $(1)))
sources   = $(foreach s,$(1),$(if $(filter %.f,$(s)),$(call rtl_files,$(s)),$(call rtl_path,$(s))))

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------
# Warnings stay fatal. Testbench waivers live in the waiver file with reasons.
VERILATOR_FLAGS  := -Wall --timing --assert --timescale 1ns/1ps \
                    --x-assign unique --x-initial unique -O3 $(WAIVERS)
VERILATOR_FLAGS  += $(VERILATOR_EXTRA_FLAGS)
VERILATOR_RUN   := +verilator+rand+reset+2

# Every model of make test carries line coverage with its branch points, so
# the test run is the coverage run (dv/coverage/coverage.mk). Toggle coverage
# is left out. Every build command, unit and top level, takes COV_FLAGS, and
# every run command takes COV_PLUSARGS, which run.% sets to name the run's
# data file and, for the top-level harness, its cover-point file. The
# configuration file turns the counters off where they cost more than they
# show. COVERAGE=0 builds without the counters.
COVERAGE        ?= 1
COV_FLAGS       := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user \
                       $(abspath dv/coverage/coverage.vlt))
COV_DATA        ?= $(BUILD)/coverage/data
COV_DATA_ABS     = $(abspath $(COV_DATA))
COV_PLUSARGS    ?=
VERILATOR_FLAGS  += $(COV_FLAGS)

# Models are compiled under the job server of the calling make, and the
# Verilator run-time objects are compiled once per compile command. The
# code that runs every clock gets VERILATOR_CXXOPT. Constructors and initial
# blocks run once, so their large files are compiled without optimization.
# The models in VERILATOR_QUICK get VERILATOR_CXXOPT_QUICK instead, those
# of the mutant rows too. Each was timed both ways, and its compile and tests
# together take less processor time at -O0. The models in VERILATOR_MID get
# VERILATOR_CXXOPT_MID. Their tests ran up to nine times as long at -O0, and
# at -O1 compile and tests together take less than at -O0 or -O2.
VERILATOR_CXXOPT       ?= -O2
VERILATOR_CXXOPT_QUICK ?= -O0
VERILATOR_CXXOPT_MID   ?= -O1
VERILATOR_QUICK        := acq_in acq_in_st1 acq_regs acq_regs_small codegen codemem_arb \
                          common_async_fifo_power_up common_fifo common_fifo_out_reg \
                          common_fifo_out_reg_macro common_fifo_out_reg_odd common_ram \
                          common_ram_macro det_fft1024 fe fe_sb2 fft_pipe_1024 fft_pipe_2048_inv \
                          fft_pipe_4096 fft_twiddle_factors_step0 fft_twiddle_factors_step4 \
                          fft_twiddle_step0 fft_twiddle_step3 host_dma host_large host_small \
                          lock_ch16 loop_ch128 sched_small timebase_pps timebase_wide
VERILATOR_MID          := fft_engine_1024 fft_pipe fft_pipe_inv lockloop ring_sb2
VERILATOR_RUNTIME      ?= $(TEST_BUILD_ABS)/runtime
VERILATOR_CXXOPT_MUTANT ?= -O1
cxxopt          = $(if $(filter $(1),$(VERILATOR_QUICK)),$(VERILATOR_CXXOPT_QUICK),$(if \
                      $(filter $(1),$(VERILATOR_MID)),$(VERILATOR_CXXOPT_MID),$(if \
                      $(filter $(1),$(MUTANT_BUILDS)),$(VERILATOR_CXXOPT_MUTANT),$(VERILATOR_CXXOPT))))

# Models of the tests that decide the mutant rows of make mutants-ci. Each is
# built as the rows build it, without module inlining and at -O1, so the
# rows find it built and cached and compile only the module they change.
# Without optimization the longest of their tests ran ten times slower. The
# DFG pass is off in these models too, because it numbers its temporaries
# across modules, so a change in one module renames variables in the files
# of others. MUTANT_BUILDS is formed after the test fragments are read.
# make mutants passes MUTANT_SCOPE=all, so the models of every row are built
# that way in its own work folder.
MUTANT_TABLE    := dv/mutants/table.tsv
MUTANT_CI_ROWS  := dv/mutants/ci_rows.txt
MUTANT_SCOPE    ?= ci
MUTANT_TESTS     = $(shell awk -F'\t' 'NR == FNR { split($$0, w, " "); row[w[1]] = 1; next } \
                       $$1 ~ /^m[0-9]/ && ("$(MUTANT_SCOPE)" == "all" || ($$1 in row)) { print $$8 }' \
                       $(MUTANT_CI_ROWS) $(MUTANT_TABLE) | sort -u)
mutant_flags     = $(if $(filter $(1),$(MUTANT_BUILDS)),-fno-inline -fno-dfg)

# The testbenches of the models below are compiled at -O0. Each is one
# coroutine of 40,000 to 120,000 lines, which took GCC 100 s to 190 s at -O1
# and takes 15 s to 25 s at -O0, while their tests run for seconds. The
# scheduler's tests run three times as long with its testbench at -O0, 24 s
# against 8 s, but its compile takes 78 s less. This needs the testbench
# module in files of its own, so it applies only to models in MUTANT_BUILDS.
VERILATOR_TB_O0 := det host lock lock_ch16 sched timebase
tb_flags         = $(if $(filter $(1),$(filter $(VERILATOR_TB_O0),$(MUTANT_BUILDS))),--unoptimized $(2))

# The compiler runs through ccache where it is installed. The cache is shared
# with make mutants, whose models lie deeper in the build folder, so paths
# stay absolute and the folder of a compile is not hashed. scripts/verilate.py
# writes a checksum beside each precompiled header, which ccache hashes in
# place of the header.
OBJCACHE        ?= $(if $(shell command -v ccache),ccache)
ifneq ($(OBJCACHE),)
export CCACHE_DIR        ?= $(abspath $(BUILD)/ccache)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,pch_external_checksum,time_macros,include_file_mtime,include_file_ctime
endif
# The Verilator run-time objects are compiled at -O3. Every assertion asks
# the context whether assertions are on, and at -O2 that call loops over the
# assertion types. It took 11% of the processor time of the top-level tests,
# and half as much once -O3 unrolled the loop.
VERILATOR_MAKE  = OPT_FAST=$(call cxxopt,$(1)) OPT_SLOW=-O0 OPT_GLOBAL=-O3 $(if $(OBJCACHE),OBJCACHE=$(OBJCACHE))
VERILATE        = $(PYTHON) $(abspath scripts/verilate.py) --runtime $(VERILATOR_RUNTIME) --jobs $(JOBS) \
                  $(addprefix --make ,$(call VERILATOR_MAKE,$(1)))

# $(call verilator_build,BUILD,TOP,SOURCES,EXTRA_FLAGS)
# SOURCES holds .f lists and testbench files. Builds sharing a directory are
# serialized by a lock, verilation is skipped when its inputs are unchanged,
# and make compiles only what changed.
define verilator_build
.PHONY: build.$(1)
build.$(1):
	+@$$(call VERILATE,$(1)) $$(call tb_flags,$(1),$(2)) --mdir $$(TEST_BUILD_ABS)/$(1)/obj \
	    --log $$(TEST_BUILD_ABS)/$(1)/build.log -- \
	    $$(VERILATOR) $$(VERILATOR_FLAGS) $$(call mutant_flags,$(1)) --cc --exe --main --timing \
	    --top-module $(2) -o sim $(4) $$(call sources,$(3))
endef

# $(call verilator_run,TEST,BUILD,SEED,PLUSARGS)
define verilator_run
TESTS += $(1)
BUILD_OF.$(1) := $(2)
.PHONY: test.$(1)
$(if $(filter $(1),$(2)),,build.$(1): build.$(2))
test.$(1): $$(if $$(RUN_ONLY),,build.$(2))
	@mkdir -p $$(TEST_BUILD_ABS)/run.$(1)
	cd $$(TEST_BUILD_ABS)/run.$(1) && $$(TEST_BUILD_ABS)/$(2)/obj/sim \
	    +verilator+seed+$(3) $$(VERILATOR_RUN) $(4) $$(COV_PLUSARGS)
endef

define newline


endef

# $(call verilator_test,TEST,TOP,SOURCES,SEED,EXTRA_FLAGS,PLUSARGS)
verilator_test = $(call verilator_build,$(1),$(2),$(3),$(5))$(newline)$(call verilator_run,$(1),$(1),$(4),$(6))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Each dv/unit/<unit>/tests.mk and dv/top/tests.mk appends its test names to
# TESTS and defines, for every name, a phony build.<name> that only builds and
# a phony test.<name> that builds, runs and exits non-zero on a failure. The
# macros above define both. RTL is read only through .f lists, so RTL_ROOT
# can point a test at a mutated copy.
TESTS :=
TESTS_LONG :=
include $(sort $(wildcard dv/unit/*/tests.mk)) $(wildcard dv/top/tests.mk)
include dv/formal/formal.mk dv/coverage/coverage.mk dv/gate/gate.mk
MUTANT_BUILDS := $(sort $(foreach t,$(MUTANT_TESTS),$(BUILD_OF.$(t))))
DUPLICATES = $(strip $(foreach t,$(sort $(TESTS)),$(if $(filter-out 1,$(words $(filter $(t),$(TESTS)))),$(t))))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: help lint lint-regs lint-common elab test test-long test-times synth synth-unit synth-lines synth-ports pnr pnr-step mutants mutants-ci \
        mutants-equiv \
        format format-check clean

help:
	@echo "make lint       Verilator -Wall and slang on every shipped build"
	@echo "make test       every test, or one with T=<name>"
	@echo "make test-long  the long runs outside make test"
	@echo "make accuracy-pooled  pooled tracking accuracy on the model (accuracy-sweep: code bias, accuracy-sweep-pooled: every sweep condition pooled)"
	@echo "make test-times keep the test times of the last make test for the run order"
	@echo "make elab       Yosys elaboration checks of the default build"
	@echo "make synth      ASAP7 synthesis and timing of the default build (OpenROAD flow)"
	@echo "make synth-unit synthesis and timing of one unit, UNIT=<unit>"
	@echo "make synth-lines generic gates of one unit by source line, UNIT=<unit>"
	@echo "make synth-ports combinational port-to-port paths of one unit, UNIT=<unit>"
	@echo "make pnr        ASAP7 place and route of every unit in turn (OpenROAD flow), one with UNIT=<unit>"
	@echo "make pnr-step   one unit up to a flow step, UNIT=<unit> PNR_STEP=<synth|floorplan|place|cts|grt>"
	@echo "make gate-units unit tests on synthesized and routed unit netlists (Icarus), one with gate-<unit>"
	@echo "make gate-reset the netlist of make synth from unknown state through reset (Icarus, FLOW_PARAMS)"
	@echo "make gate-top   one top-level test with unit netlists in place of their RTL (Verilator)"
	@echo "make mutants    every row of the mutant table (mutants-ci: the rows in $(MUTANT_CI_ROWS))"
	@echo "make mutants-equiv  equivalence proofs of surviving mutant rows"
	@echo "make formal     SymbiYosys proofs of the queues, scheduler and ring reader"
	@echo "make formal-ci  the proofs of make formal that finish within minutes"
	@echo "make coverage   check the line, branch and cover-point coverage of the last make test"
	@echo "make format     verible-verilog-format on rtl/"
	@echo "make clean      remove $(BUILD)/"

# --- lint --------------------------------------------------------------------
lint: lint-regs lint-common $(addprefix lint.,$(BUILDS))

lint-regs:
	@$(PYTHON) scripts/check_regs.py --out $(BUILD)/lint

COMMON_TOPS := dgn_sync2 dgn_pulse_sync dgn_hs_sync dgn_async_fifo dgn_fifo \
               dgn_rr_arb dgn_ram_sp dgn_ram_1r1w
# Macro tilings checked by lint: module and parameters
MACRO_LINT  := dgn_ram_sp:DEPTH=2608:WIDTH=512 dgn_ram_sp:DEPTH=16384:WIDTH=64 \
               dgn_ram_sp:DEPTH=300:WIDTH=20 dgn_ram_1r1w:DEPTH=128:WIDTH=640 \
               dgn_ram_1r1w:DEPTH=40:WIDTH=200

lint-common:
	@for top in $(COMMON_TOPS); do \
	    echo "lint common $$top"; \
	    $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) --top-module $$top \
	        $(call rtl_files,rtl/common/common.f); \
	done
	@echo "lint common dgn_fifo OUT_REG=1"
	@$(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) --top-module dgn_fifo -GOUT_REG=1 \
	    $(call rtl_files,rtl/common/common.f)
	@for spec in $(MACRO_LINT); do \
	    set -- $${spec//:/ }; \
	    echo "lint common $$1 $$2 $$3 with macros"; \
	    $(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) +define+DGN_ASAP7_MACROS --top-module $$1 \
	        -G$$2 -G$$3 $(call rtl_files,rtl/common/common.f rtl/common/asap7/models.f); \
	done
	@echo "lint common slang"
	@$(SLANG) -q -Werror $(call rtl_files,rtl/common/common.f)
	@$(SLANG) -q -Werror -D DGN_ASAP7_MACROS \
	    $(call rtl_files,rtl/common/common.f rtl/common/asap7/models.f)

lint.%:
	@echo "lint $(TOP) $(PARAMS.$*)"
	@$(VERILATOR) --lint-only --quiet -Wall $(WAIVERS) --top-module $(TOP) \
	    $(addprefix -G,$(PARAMS.$*)) $(call rtl_files,rtl/dgn.f)
	@$(SLANG) -q -Werror --top $(TOP) $(addprefix -G ,$(PARAMS.$*)) $(call rtl_files,rtl/dgn.f)

# --- elab --------------------------------------------------------------------
elab:
	@$(PYTHON) scripts/elab.py --root $(RTL_ROOT_ABS) --top $(TOP) --out $(BUILD)/elab \
	    $(addprefix -G ,$(PARAMS.default))

# --- test --------------------------------------------------------------------
# The runner starts the longest tests first, by the times in TEST_TIMES.
# make test-times writes the times of the last make test into that file and
# keeps the earlier times of tests that did not run.
RUN_LOGS   ?= $(BUILD)/logs/test
TEST_TIMES := dv/test_times.txt

test:
	$(if $(TESTS),,$(error no tests are defined))
	$(if $(filter-out $(TESTS),$(T)),$(error unknown test $(filter-out $(TESTS),$(T))))
	$(if $(DUPLICATES),$(error tests defined twice: $(DUPLICATES)))
	@RTL_ROOT=$(RTL_ROOT_ABS) TEST_BUILD=$(TEST_BUILD_ABS) \
	    dv/run_tests.sh -j $(JOBS) -t $(TEST_TIMEOUT) -l $(RUN_LOGS) \
	    -k dv/known_issues.txt -w $(TEST_TIMES) $(if $(COV_FLAGS),-c $(COV_DATA_ABS)) $(or $(T),$(TESTS))

test-times:
	@test -s $(RUN_LOGS)/times.txt || { echo "no times in $(RUN_LOGS)/times.txt, run make test first"; exit 1; }
	@{ echo "# Generated by make test-times from the logs of make test. Do not edit."; \
	   echo "# Test, wall seconds, processor seconds"; \
	   { cat $(RUN_LOGS)/times.txt; grep -v '^#' $(TEST_TIMES) 2> /dev/null || true; } | \
	       awk '!seen[$$1]++' | sort -k3,3nr -k1,1; } > $(TEST_TIMES).part
	@mv $(TEST_TIMES).part $(TEST_TIMES)
	@echo "$(TEST_TIMES) rewritten from $(RUN_LOGS)/times.txt"

# Long runs, outside make test
test-long:
	$(if $(TESTS_LONG),,$(error no long tests are defined))
	@RTL_ROOT=$(RTL_ROOT_ABS) TEST_BUILD=$(TEST_BUILD_ABS) \
	    dv/run_tests.sh -j $(JOBS) -t $(TEST_TIMEOUT_LONG) -l $(RUN_LOGS) \
	    -k dv/known_issues.txt $(TESTS_LONG)

# One test for dv/run_tests.sh, after its build: make test.<name> under the
# time limit, with the exit code, wall seconds and processor seconds (user
# and system) written to <name>.rc. RUN_ONLY leaves out the unit model
# build, which has just been made. With COV_RUN set (run_tests.sh -c), the
# run writes its coverage data to COV_RUN/<name>.dat, and the top-level
# harness its cover points to COV_RUN/<name>.cover.
run.%: build.%
	@mkdir -p $(RUN_LOGS)
	@start=$$(date +%s); rc=0; TIMEFORMAT='%U %S'; \
	    { time timeout -k 10 $(TEST_TIMEOUT) $(MAKE) --no-print-directory -s RUN_ONLY=1 $(if $(COV_RUN), \
	        COV_PLUSARGS="+verilator+coverage+file+$(COV_RUN)/$*.dat +cover_file=$(COV_RUN)/$*.cover") \
	        test.$* > $(RUN_LOGS)/$*.log 2>&1 || rc=$$?; } 2> $(RUN_LOGS)/$*.cpu; \
	    read -r user system < $(RUN_LOGS)/$*.cpu; \
	    cpu=$$(awk -v u="$$user" -v s="$$system" 'BEGIN { printf "%.0f", u + s }'); \
	    echo "$$rc $$(($$(date +%s) - start)) $$cpu" > $(RUN_LOGS)/$*.rc

# --- mutants -----------------------------------------------------------------
# Every row shares the Verilator run-time objects and the object cache with
# make test. The unmutated runs of make mutants-ci use the models of make
# test, which are built with the mutant flags, and a test that passed in the
# last make test after every source change is not run again. Those of make
# mutants, whose top-level rows compile the top level without optimization,
# are built in the work folder.
MUTANTS = $(PYTHON) scripts/mutants.py --work $(BUILD)/mutants --runtime $(VERILATOR_RUNTIME) \
          $(if $(OBJCACHE),--ccache-dir $(CCACHE_DIR),--objcache none)

# MUTANT_ROWS limits make mutants to the given row ids
MUTANT_ROWS ?=

mutants:
	$(MUTANTS) run --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(MUTANT_ROWS),--only $(MUTANT_ROWS))

mutants-ci:
	$(MUTANTS) --baseline-build $(TEST_BUILD_ABS) run --ci --jobs $(JOBS) --timeout $(TEST_TIMEOUT) \
	    --test-logs $(RUN_LOGS)

# Equivalence proofs of the surviving rows that have settings in dv/mutants/eqy
mutants-equiv:
	$(PYTHON) dv/mutants/eqy/equiv.py --work $(BUILD)/mutants/equiv

# --- ASAP7 flow --------------------------------------------------------------
# FLOW_PARAMS overrides top parameters as name/value pairs, for example
# FLOW_PARAMS="CHANNELS 8 STREAMS 1". Empty means the default build.
FLOW_PARAMS  ?=
FLOW_VARIANT ?= $(if $(strip $(FLOW_PARAMS)),$(subst $(eval) ,_,$(strip $(FLOW_PARAMS))),default)
FLOW_JOBS    ?= $(JOBS)

# Units for make synth-unit: top module, then file lists after common.f. A
# unit not listed here is dgn_<unit> from rtl/<unit>/<unit>.f, with its own
# default parameters. The acquisition units read the whole acquisition list,
# because their packages come first in it.
SYN_UNIT.lane     := dgn_lane rtl/codegen/codegen.f rtl/lane/lane.f
SYN_UNIT.codegen  := dgn_codegen rtl/codegen/codegen.f
SYN_UNIT.codemem  := dgn_codemem rtl/codegen/codegen.f
SYN_UNIT.evq      := dgn_evq rtl/lane/evq.f
SYN_UNIT.acq_in   := dgn_acq_in rtl/codegen/codegen.f rtl/acq/acq.f
SYN_UNIT.fft      := dgn_fft rtl/codegen/codegen.f rtl/acq/acq.f
SYN_UNIT.fft_pipe := dgn_fft_pipe rtl/codegen/codegen.f rtl/acq/acq.f
SYN_UNIT.det      := dgn_det rtl/codegen/codegen.f rtl/acq/acq.f
# The acquisition wrapper, the 1PPS block and the code memory arbiter are
# synthesized only with the top level, and are listed for make synth-ports.
SYN_UNIT.acq      := dgn_acq rtl/codegen/codegen.f rtl/acq/acq.f
SYN_UNIT.pps      := dgn_pps rtl/timebase/timebase.f
SYN_UNIT.arb      := dgn_codemem_arb rtl/codegen/codegen.f rtl/top/dgn_codemem_arb.sv
SYN_UNIT.acq_regs := dgn_acq_regs rtl/codegen/codegen.f rtl/acq/acq.f
UNIT         ?=
unit_top      = $(or $(firstword $(SYN_UNIT.$(1))),dgn_$(1))
unit_lists    = rtl/common/common.f $(or $(wordlist 2,99,$(SYN_UNIT.$(1))),rtl/$(1)/$(1).f)
UNIT_TOP      = $(call unit_top,$(UNIT))
UNIT_LISTS    = $(call unit_lists,$(UNIT))

# UNIT_PARAMS overrides unit parameters as name/value pairs, with its own
# flow variant.
UNIT_PARAMS  ?=
UNIT_SUFFIX   = $(if $(strip $(UNIT_PARAMS)),_$(subst $(eval) ,_,$(strip $(UNIT_PARAMS))))

# Units of the default build that are synthesized on their own, once each.
# Their parameters are those of the default build, and LANE_ID reaches only
# assertions, so one lane netlist serves all four lanes.
SYN_HIER_UNITS := fe ring lane codemem evq sched lock loop timebase host acq_in fft det
SYN_WORK        = $(abspath $(BUILD)/syn)
syn_results     = $(SYN_WORK)/results/asap7/dgn/$(1)
syn_reports     = $(SYN_WORK)/reports/asap7/dgn/$(1)
syn_logs        = $(SYN_WORK)/logs/asap7/dgn/$(1)

# ABC can stall when TMPDIR is a long path, so the flow gets TMPDIR=/tmp.
# $(call orfs,DESIGN,VARIANT,FILE LISTS,PARAMS[,MAKE VARIABLES])
orfs = $(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow)) \
       TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
           FLOW_VARIANT=$(2) DGN_ROOT=$(CURDIR) DGN_DESIGN=$(1) NUM_CORES=$(FLOW_JOBS) \
           DGN_TOP_PARAMS="$(4)" DGN_VERILOG_FILES="$(call sources,$(3))" $(5)

# Synthesis, then setup timing at both corners and the summary of cells per
# unit and slack per clock. The summary fails on a missing report or section.
# $(call synth_flow,DESIGN,VARIANT,FILE LISTS,PARAMS)
define synth_flow
	$(call orfs,$(1),$(2),$(3),$(4)) synth
	$(call orfs,$(1),$(2),$(3),$(4)) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=dgn_sta
	$(PYTHON) scripts/syn_report.py --design $(1) --variant $(2) \
	    --reports $(call syn_reports,$(2)) --logs $(call syn_logs,$(2))
endef

# The default build is synthesized unit by unit, because one Yosys run of
# the whole design takes longer than a working day on a shared machine. The
# top level and the acquisition wrapper are synthesized with every unit as a
# black box, then the unit netlists are read with theirs and setup is timed
# across the whole design. Other parameter sets are small enough to run whole.
SYN_HIER_TOPS     = $(foreach u,$(SYN_HIER_UNITS),$(call unit_top,$(u)))
SYN_HIER_NETLISTS = $(call syn_results,top_glue)/dgn_glue.v \
                    $(foreach u,$(SYN_HIER_UNITS),$(call syn_results,unit_$(u))/1_2_yosys.v)

define synth_unit_netlist
	$(call orfs,$(call unit_top,$(1)),unit_$(1),$(call unit_lists,$(1)),) synth

endef

synth:
ifeq ($(strip $(FLOW_PARAMS)),)
	$(foreach u,$(SYN_HIER_UNITS),$(call synth_unit_netlist,$(u)))
	$(call orfs,$(TOP),top_glue,rtl/dgn.f,,DGN_BLACKBOXES="$(SYN_HIER_TOPS)") \
	    $(call syn_results,top_glue)/1_2_yosys.v
	$(PYTHON) scripts/syn_glue.py --netlist $(call syn_results,top_glue)/1_2_yosys.v \
	    --out $(call syn_results,top_glue)/dgn_glue.v --units $(SYN_HIER_TOPS) --ignore LANE_ID \
	    --sources $(call rtl_files,rtl/dgn.f)
	$(call orfs,$(TOP),$(FLOW_VARIANT),rtl/dgn.f,,DGN_NETLISTS="$(SYN_HIER_NETLISTS)") synth
	$(call orfs,$(TOP),$(FLOW_VARIANT),rtl/dgn.f,,DGN_NETLISTS="$(SYN_HIER_NETLISTS)") \
	    run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=dgn_sta
	$(PYTHON) scripts/syn_report.py --design $(TOP) --variant $(FLOW_VARIANT) \
	    --reports $(call syn_reports,$(FLOW_VARIANT)) --logs $(call syn_logs,$(FLOW_VARIANT)) \
	    --glue $(call syn_reports,top_glue) \
	    $(foreach u,$(SYN_HIER_UNITS),--unit $(call unit_top,$(u))=$(call syn_reports,unit_$(u))) \
	    --netlists $(SYN_HIER_NETLISTS)
else
	$(call synth_flow,$(TOP),$(FLOW_VARIANT),rtl/dgn.f,$(FLOW_PARAMS))
endif

synth-unit:
	$(if $(UNIT),,$(error UNIT must name a unit, for example UNIT=lane))
	$(call synth_flow,$(UNIT_TOP),unit_$(UNIT)$(UNIT_SUFFIX),$(UNIT_LISTS),$(UNIT_PARAMS))

# Generic gates of one unit by source line, before technology mapping
synth-lines:
	$(if $(UNIT),,$(error UNIT must name a unit, for example UNIT=sched))
	$(PYTHON) scripts/syn_lines.py --design $(UNIT_TOP) --work $(SYN_WORK)/lines/$(UNIT) \
	    --yosys $(YOSYS) $(call rtl_files,$(UNIT_LISTS))

# Combinational port-to-port paths of one unit, from its RTL on generic gates.
# PORTS_BOXES names modules kept as black boxes, for example dgn_fft in the
# acquisition wrapper.
SYN_MACRO_LIBS = $(foreach m,fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 \
                   fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64, \
                   $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

PORTS_BOXES ?=

synth-ports:
	$(if $(UNIT),,$(error UNIT must name a unit, for example UNIT=lock))
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow))
	mkdir -p $(SYN_WORK)/ports
	DGN_DESIGN=$(UNIT_TOP) DGN_FILES="$(call sources,$(UNIT_LISTS))" \
	    DGN_MACRO_LIBS="$(SYN_MACRO_LIBS)" DGN_BOXES="$(PORTS_BOXES)" DGN_OUT=$(SYN_WORK)/ports/$(UNIT).txt \
	    $(YOSYS) -q -l $(SYN_WORK)/ports/$(UNIT).log -c syn/feedthrough.tcl
	@awk 'NF > 1' $(SYN_WORK)/ports/$(UNIT).txt

# Place and route, unit by unit. Plain make pnr lays out every unit of
# PNR_UNITS in turn, carries on past a unit that fails, and fails at the end
# if any did. make pnr UNIT=<unit> lays out one unit, from the unit's own
# synthesis to the final report, then prints the summary of slack, DRC
# count and area. The summary fails on a missing report or section.
PNR_UNITS := evq codemem pps timebase fe acq_regs host ring sched lock loop lane acq_in det fft

# A unit past 40,000 cells in the default build is laid out at reduced size
# where its parameters shrink it, with every build parameter it has at its
# smallest legal value. The lock unit, loop processor and acquisition input
# are no smaller there, and the lane has no parameter, so they are laid out
# at full size.
PNR_PARAMS.host   := CHANNELS 8 STREAMS 1 SAMPLE_BITS 2 FFT_MAX 1024
PNR_PARAMS.ring   := STREAMS 1 SAMPLE_BITS 2
PNR_PARAMS.sched  := CHANNELS 8 STREAMS 1
PNR_PARAMS.det    := FFT_MAX 1024
PNR_PARAMS.fft    := FFT_MAX 1024

# The memory of detailed routing grows with its threads, so a layout runs
# on four threads at most unless FLOW_JOBS is given on the command line.
PNR_JOBS ?= $(firstword $(filter $(JOBS),1 2 3) 4)
pnr pnr-step: FLOW_JOBS = $(PNR_JOBS)

pnr_params  = $(PNR_PARAMS.$(1))
pnr_variant = pnr_$(1)$(if $(strip $(PNR_PARAMS.$(1))),_reduced)
PNR_VARIANT = $(call pnr_variant,$(UNIT))
PNR_FLOW    = $(call orfs,$(UNIT_TOP),$(PNR_VARIANT),$(UNIT_LISTS),$(call pnr_params,$(UNIT)))

pnr:
ifeq ($(strip $(UNIT)),)
	@failed=; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "make pnr: failed:$$failed" >&2; exit 1; fi; \
	echo "make pnr: every unit passed"
else
	$(PNR_FLOW) finish
	$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=dgn_pnr_sta
	$(PYTHON) scripts/pnr_report.py --design $(UNIT_TOP) --params "$(call pnr_params,$(UNIT))" \
	    --reports $(call syn_reports,$(PNR_VARIANT)) --logs $(call syn_logs,$(PNR_VARIANT))
endif

# One unit up to a flow step, in the variant of make pnr, so a later
# make pnr of the unit carries on from the results. Nothing is timed or
# summarized here beyond the flow's own reports of the step.
PNR_STEPS = synth floorplan place cts grt

pnr-step:
	$(if $(UNIT),,$(error UNIT must name a unit, for example UNIT=evq))
	$(if $(and $(filter 1,$(words $(PNR_STEP))),$(filter $(PNR_STEPS),$(PNR_STEP))),,$(error PNR_STEP must be one of $(PNR_STEPS)))
	$(PNR_FLOW) $(PNR_STEP)

# --- housekeeping ------------------------------------------------------------
RTL_SOURCES = $(shell find rtl -name '*.sv')

format:
	$(VERIBLE_FMT) --inplace $(RTL_SOURCES)

format-check:
	$(VERIBLE_FMT) --verify --inplace $(RTL_SOURCES)

clean:
	rm -rf $(BUILD)
