# =============================================================================
# gate.mk : time base unit tests on its netlists in Icarus Verilog
# =============================================================================

# The netlists come from make pnr UNIT=timebase. The synthesized netlist and
# the routed one each run every time base test at the default build's size,
# with the standard-cell models of the platform and every flop unknown at
# the start. Outside CI, because the netlists take an hour of routing.
IVERILOG   ?= iverilog
VVP        ?= vvp
GATE_WORK   = $(abspath $(BUILD)/gate)
GATE_CELLS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_TESTS := ticks lags late_start stop stop_in_flight stream fifth random reset first_channel

GATE_NETLIST.synth  = $(call syn_results,pnr_timebase)/1_2_yosys.v
GATE_NETLIST.routed = $(call syn_results,pnr_timebase)/6_final.v

GATE_SOURCES := rtl/common/dgn_pkg.sv dv/common/dgn_tb_pkg.sv dv/common/dgn_tb_watchdog.sv \
                dv/unit/timebase/tb_timebase.sv dv/gate/dgn_timebase_gate.sv
GATE_FLAGS   := -g2012 -gno-assertions -P tb_timebase.CHANNELS=64 -P tb_timebase.STREAMS=4 \
                -s tb_timebase

# The netlist module is renamed so that the wrapper can take its place and
# keep the parameters of the testbench. Icarus cannot model the cells' ifnone
# paths, which only carry timing, so that message is filtered.
# $(call gate_run,NETLIST)
define gate_run
	@test -s $(GATE_NETLIST.$(1)) || { echo "gate: $(GATE_NETLIST.$(1)) is missing, run make pnr UNIT=timebase"; exit 1; }
	@test -d $(GATE_CELLS) || { echo "gate: cell models $(GATE_CELLS) are missing"; exit 1; }
	@mkdir -p $(GATE_WORK)/$(1)
	@echo '`timescale 1ns/1ps' > $(GATE_WORK)/timescale.v
	sed 's/^module dgn_timebase\([ (]\)/module dgn_timebase_netlist\1/' $(GATE_NETLIST.$(1)) > $(GATE_WORK)/$(1)/netlist.v
	@grep -q '^module dgn_timebase_netlist[ (]' $(GATE_WORK)/$(1)/netlist.v || { echo "gate: no dgn_timebase in $(GATE_NETLIST.$(1))"; exit 1; }
	$(IVERILOG) $(GATE_FLAGS) -o $(GATE_WORK)/$(1)/sim.vvp $(GATE_WORK)/timescale.v $(GATE_SOURCES) \
	    $(GATE_WORK)/$(1)/netlist.v $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v 2>&1 | \
	    { grep -v 'sorry: ifnone with an edge-sensitive path' || true; }
	@for test in $(GATE_TESTS); do \
	    log=$(GATE_WORK)/$(1)/$$test.log; \
	    if timeout $(TEST_TIMEOUT_LONG) $(VVP) -n $(GATE_WORK)/$(1)/sim.vvp +TEST=$$test > $$log 2>&1 \
	        && grep -q "^timebase_$$test: PASS" $$log; then \
	        echo "gate $(1) $$test: $$(grep "^timebase_$$test: PASS" $$log)"; \
	    else \
	        echo "gate $(1) $$test: FAIL, see $$log"; exit 1; \
	    fi; \
	done

endef

.PHONY: gate-timebase
gate-timebase:
	$(if $(FLOW_HOME),,$(error FLOW_HOME must point at the OpenROAD flow))
	$(call gate_run,synth)
	$(call gate_run,routed)
