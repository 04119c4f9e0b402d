# =============================================================================
# gate.mk : unit tests and reset checks on netlists in Icarus Verilog
# =============================================================================

# Outside CI. Netlists are never built here. A missing synthesized netlist
# fails with the make target that writes it, and a routed netlist is run
# where make pnr has left one, unless GATE_ROUTED=required makes its absence
# a failure too.
IVERILOG    ?= iverilog
VVP         ?= vvp
GATE_ROUTED ?= where-present
GATE_WORK    = $(abspath $(BUILD)/gate)
GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACROS  = $(call rtl_files,rtl/common/asap7/models.f)
GATE_PKGS   := rtl/common/dgn_pkg.sv rtl/common/dgn_reg_pkg.sv dv/common/dgn_tb_pkg.sv

gate_synth_netlist  = $(call syn_results,unit_$(1))/1_2_yosys.v
gate_routed_netlist = $(call syn_results,pnr_$(1))/6_final.v

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Units with a layout whose unit testbench Icarus reads. Each runs at the
# size of its netlist, which is the default build's.
GATE_UNITS := timebase evq

GATE_TB.timebase      := tb_timebase
GATE_SOURCES.timebase := dv/common/dgn_tb_watchdog.sv dv/unit/timebase/tb_timebase.sv
GATE_FLAGS.timebase   := -P tb_timebase.CHANNELS=64 -P tb_timebase.STREAMS=4
GATE_TESTS.timebase   := ticks lags late_start stop stop_in_flight stream stream_bound fifth random \
                         reset first_channel period_taken enable_again
GATE_ARGS.timebase     = +TEST=$$test
GATE_PASS.timebase     = ^timebase_$$test: PASS

GATE_TB.evq      := tb_evq
GATE_SOURCES.evq := dv/unit/lane/tb_evq.sv
GATE_FLAGS.evq   :=
GATE_TESTS.evq   := evq
GATE_ARGS.evq     = +seed=51
GATE_PASS.evq     = ^PASS evq

# -----------------------------------------------------------------------------
# Netlist preparation
# -----------------------------------------------------------------------------
# The netlist's top module is renamed so that the wrapper in dv/gate/ can take
# its place under the testbench with the parameters of the RTL.
# $(call gate_netlist,UNIT,NETLIST,OUT)
define gate_netlist
	@mkdir -p $(dir $(3))
	sed 's/^module $(call unit_top,$(1))\([ (]\)/module $(call unit_top,$(1))_netlist\1/' $(2) > $(3)
	@grep -q '^module $(call unit_top,$(1))_netlist[ (]' $(3) \
	    || { echo "gate: no module $(call unit_top,$(1)) in $(2)"; exit 1; }
endef

# -----------------------------------------------------------------------------
# Unit runs
# -----------------------------------------------------------------------------
# Every flop starts unknown. Icarus cannot model the cells' ifnone paths,
# which only carry timing, so that message is filtered. A test passes on its
# pass line with no failed check of the wrapper in its log.
# $(call gate_run,UNIT,KIND)
define gate_run
	@echo "gate $(1) $(2): netlist $(call gate_$(2)_netlist,$(1))"
	$(call gate_netlist,$(1),$(call gate_$(2)_netlist,$(1)),$(GATE_WORK)/$(1)/$(2)/netlist.v)
	$(IVERILOG) -g2012 -gno-assertions -s $(GATE_TB.$(1)) $(GATE_FLAGS.$(1)) \
	    -o $(GATE_WORK)/$(1)/$(2)/sim.vvp $(GATE_WORK)/timescale.v $(GATE_PKGS) \
	    $(GATE_SOURCES.$(1)) dv/gate/dgn_$(1)_gate.sv $(GATE_WORK)/$(1)/$(2)/netlist.v \
	    $(GATE_MACROS) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v 2>&1 | \
	    { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }
	@for test in $(GATE_TESTS.$(1)); do \
	    log=$(GATE_WORK)/$(1)/$(2)/$$test.log; \
	    if timeout $(TEST_TIMEOUT_LONG) $(VVP) -n $(GATE_WORK)/$(1)/$(2)/sim.vvp $(GATE_ARGS.$(1)) \
	            > $$log 2>&1 && grep -q "$(GATE_PASS.$(1))" $$log && ! grep -q 'CHECK FAILED' $$log; then \
	        echo "gate $(1) $(2) $$test: $$(grep "$(GATE_PASS.$(1))" $$log)"; \
	    else \
	        echo "gate $(1) $(2) $$test: FAIL, see $$log"; exit 1; \
	    fi; \
	done

endef

# A routed netlist that is missing is reported, and fails with GATE_ROUTED=required
# $(call gate_routed,UNIT)
define gate_no_routed
	@echo "gate $(1) routed: not run, no $(call gate_routed_netlist,$(1)) (make pnr UNIT=$(1))"
	@$(if $(filter required,$(GATE_ROUTED)),exit 1,true)
endef
gate_routed = $(if $(wildcard $(call gate_routed_netlist,$(1))),$(call gate_run,$(1),routed),$(call gate_no_routed,$(1)))

.PHONY: $(addprefix gate-,$(GATE_UNITS)) gate-units
$(addprefix gate-,$(GATE_UNITS)): gate-%:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow))
	@command -v $(IVERILOG) > /dev/null || { echo "gate: $(IVERILOG) not found"; exit 1; }
	@test -d $(GATE_CELLS) || { echo "gate: cell models $(GATE_CELLS) are missing"; exit 1; }
	@test -s $(call gate_synth_netlist,$*) \
	    || { echo "gate: $(call gate_synth_netlist,$*) is missing, run make synth-unit UNIT=$*"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo '`timescale 1ns/1ps' > $(GATE_WORK)/timescale.v
	$(call gate_run,$*,synth)
	$(call gate_routed,$*)

gate-units: $(addprefix gate-,$(GATE_UNITS))

# -----------------------------------------------------------------------------
# Whole design from unknown state
# -----------------------------------------------------------------------------
# The netlist of make synth for FLOW_PARAMS, every flop and macro word
# unknown, through reset and two register reads. The testbench takes the
# build parameters from FLOW_PARAMS.
GATE_RESET_NETLIST = $(call syn_results,$(FLOW_VARIANT))/1_2_yosys.v
GATE_RESET_WORK    = $(GATE_WORK)/reset_$(FLOW_VARIANT)
gate_params        = $(if $(1),-P tb_top_gate.$(word 1,$(1))=$(word 2,$(1)) $(call gate_params,$(wordlist 3,99,$(1))))

.PHONY: gate-reset
gate-reset:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow))
	@test -s $(GATE_RESET_NETLIST) || { echo "gate: $(GATE_RESET_NETLIST) is missing, run make synth$(if \
	    $(strip $(FLOW_PARAMS)), FLOW_PARAMS=\"$(FLOW_PARAMS)\")"; exit 1; }
	@echo "gate reset: netlist $(GATE_RESET_NETLIST)"
	@mkdir -p $(GATE_RESET_WORK)
	@echo '`timescale 1ns/1ps' > $(GATE_WORK)/timescale.v
	$(IVERILOG) -g2012 -gno-assertions -s tb_top_gate $(call gate_params,$(FLOW_PARAMS)) \
	    -o $(GATE_RESET_WORK)/sim.vvp $(GATE_WORK)/timescale.v $(GATE_PKGS) dv/gate/tb_top_gate.sv \
	    $(GATE_RESET_NETLIST) $(GATE_MACROS) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v 2>&1 | \
	    { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }
	@/usr/bin/time -v -o $(GATE_RESET_WORK)/time.txt timeout $(TEST_TIMEOUT_LONG) $(VVP) -n \
	    $(GATE_RESET_WORK)/sim.vvp > $(GATE_RESET_WORK)/sim.log 2>&1 && rc=0 || rc=$$?; \
	    tail -4 $(GATE_RESET_WORK)/sim.log; \
	    grep -q '^top_gate_reset: PASS' $(GATE_RESET_WORK)/sim.log && [ $$rc -eq 0 ]

# The host interface netlist alone from unknown state, through reset and a
# read of the ID register, for a machine on which the whole netlist does not
# fit in Icarus
.PHONY: gate-reset-host
gate-reset-host:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow))
	@test -s $(call gate_synth_netlist,host) \
	    || { echo "gate: $(call gate_synth_netlist,host) is missing, run make synth-unit UNIT=host"; exit 1; }
	@echo "gate reset host: netlist $(call gate_synth_netlist,host)"
	@mkdir -p $(GATE_WORK)/reset_host
	@echo '`timescale 1ns/1ps' > $(GATE_WORK)/timescale.v
	$(call gate_netlist,host,$(call gate_synth_netlist,host),$(GATE_WORK)/reset_host/netlist.v)
	$(IVERILOG) -g2012 -gno-assertions -s tb_host_reset -o $(GATE_WORK)/reset_host/sim.vvp \
	    $(GATE_WORK)/timescale.v $(GATE_PKGS) rtl/host/dgn_host_pkg.sv dv/gate/dgn_host_gate.sv \
	    dv/gate/tb_host_reset.sv $(GATE_WORK)/reset_host/netlist.v $(GATE_MACROS) $(GATE_CELLS)/*RVT*.v 2>&1 | \
	    { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }
	@$(VVP) -n $(GATE_WORK)/reset_host/sim.vvp > $(GATE_WORK)/reset_host/sim.log 2>&1 && rc=0 || rc=$$?; \
	    tail -3 $(GATE_WORK)/reset_host/sim.log; \
	    grep -q '^host_reset: PASS' $(GATE_WORK)/reset_host/sim.log && ! grep -q 'CHECK FAILED' \
	        $(GATE_WORK)/reset_host/sim.log && [ $$rc -eq 0 ]

include dv/gate/gate_top.mk

# -----------------------------------------------------------------------------
# Units whose testbench Icarus does not read
# -----------------------------------------------------------------------------
# The code memory and front end testbenches run in Verilator with the cell
# models of make gate-top. Their flops start from the random initial state of
# the unit tests instead of unknown values, so these runs check the function
# of the netlist but not its reset from unknown state.
GATE_VUNITS := codemem fe

GATE_VTB.codemem      := tb_codegen
GATE_VSOURCES.codemem := rtl/common/common.f rtl/codegen/dgn_codegen_pkg.sv rtl/codegen/dgn_codegen_comp.sv \
                         rtl/codegen/dgn_codegen.sv dv/unit/lane/tb_lane_model_pkg.sv dv/unit/codegen/tb_codegen.sv
GATE_VTESTS.codemem   := lfsr memory wrap save_restore
GATE_VARGS.codemem     = +test=$$test

GATE_VTB.fe      := tb_fe
GATE_VSOURCES.fe := rtl/common/common.f dv/unit/fe/tb_fe.sv
GATE_VTESTS.fe   := playback rf reset_pairs blank hist strobes
GATE_VARGS.fe     = +TEST=$$test

$(foreach u,$(GATE_VUNITS),$(foreach k,synth routed,$(eval $(call verilator_build,gate_$(u)_$(k),$(GATE_VTB.$(u)),\
    $(GATE_VSOURCES.$(u)) rtl/common/asap7/models.f dv/gate/dgn_$(u)_gate.sv $(GATE_WORK)/$(u)/$(k)/netlist.v \
    $(GATE_TOP_WORK)/asap7_cells.v,$(abspath dv/gate/gate.vlt)))))

# $(call gate_vrun,UNIT,KIND)
define gate_vrun
	@echo "gate $(1) $(2): netlist $(call gate_$(2)_netlist,$(1)), in Verilator"
	$(call gate_netlist,$(1),$(call gate_$(2)_netlist,$(1)),$(GATE_WORK)/$(1)/$(2)/netlist.v)
	+@$(MAKE) --no-print-directory build.gate_$(1)_$(2)
	@for test in $(GATE_VTESTS.$(1)); do \
	    log=$(GATE_WORK)/$(1)/$(2)/$$test.log; \
	    if timeout $(TEST_TIMEOUT_LONG) $(TEST_BUILD_ABS)/gate_$(1)_$(2)/obj/sim +verilator+seed+1 \
	            $(VERILATOR_RUN) $(GATE_VARGS.$(1)) > $$log 2>&1 && grep -q '^PASS' $$log; then \
	        echo "gate $(1) $(2) $$test: $$(grep '^PASS' $$log)"; \
	    else \
	        echo "gate $(1) $(2) $$test: FAIL, see $$log"; exit 1; \
	    fi; \
	done

endef

gate_vrouted = $(if $(wildcard $(call gate_routed_netlist,$(1))),$(call gate_vrun,$(1),routed),$(call gate_no_routed,$(1)))

.PHONY: $(addprefix gate-,$(GATE_VUNITS))
$(addprefix gate-,$(GATE_VUNITS)): gate-%: $(GATE_TOP_WORK)/asap7_cells.v
	@test -s $(call gate_synth_netlist,$*) \
	    || { echo "gate: $(call gate_synth_netlist,$*) is missing, run make synth-unit UNIT=$*"; exit 1; }
	$(call gate_vrun,$*,synth)
	$(call gate_vrouted,$*)

gate-units: $(addprefix gate-,$(GATE_VUNITS))
