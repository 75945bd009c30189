# =============================================================================
# gate.mk : Synthesized netlist in Icarus, outside CI
# =============================================================================

GATE_BUILD   ?= $(abspath $(or $(BUILD),build)/gate)
GATE_NETLIST ?= $(SYN_BUILD)/results/asap7/pyl_link/base/1_2_yosys.v
GATE_CELLS   ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_ARGS    ?= +test=gate_width_change +seed=1 +msgs=300
GATE_TIMEOUT ?= 5400

GATE_BENCH   := rtl/pyl_pkg.sv dv/gate/pyl_gate_pkg.sv dv/tb/pyl_tb_watchdog.sv \
                dv/gate/pyl_gate_apb.sv dv/gate/pyl_gate_axis_src.sv \
                dv/gate/pyl_gate_axis_sink.sv dv/gate/pyl_gate_phy.sv dv/gate/tb_gate.sv
GATE_MODELS  := $(strip $(file < $(MACRO_MODELS)))

.PHONY: gatesim

# Two netlist instances back to back, started from X
gatesim:
	@test -f "$(GATE_NETLIST)" \
	  || { echo "gatesim: no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@ls $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v > /dev/null \
	  || { echo "gatesim: no ASAP7 cell models in $(GATE_CELLS)"; exit 1; }
	mkdir -p $(GATE_BUILD)
	iverilog -g2012 -Irtl -s tb_gate -o $(GATE_BUILD)/tb_gate.vvp $(GATE_BENCH) $(GATE_MODELS) \
	  $(GATE_NETLIST) $(GATE_CELLS)/*RVT*.v $(GATE_CELLS)/empty.v > $(GATE_BUILD)/compile.log 2>&1 \
	  || { grep -i "error" $(GATE_BUILD)/compile.log | head -20; \
	       echo "gatesim: compile failed, see $(GATE_BUILD)/compile.log"; exit 1; }
	start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) vvp -n $(GATE_BUILD)/tb_gate.vvp $(GATE_ARGS) > $(GATE_BUILD)/run.log 2>&1; \
	status=$$?; \
	grep -E "^(NOTE|ERROR)" $(GATE_BUILD)/run.log | head -40; \
	grep -E "^(PASS|FAIL)" $(GATE_BUILD)/run.log; \
	echo "gatesim: $(GATE_NETLIST), $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 || { echo "gatesim: vvp exit $$status (124 is the $(GATE_TIMEOUT) s limit)"; exit 1; }; \
	! grep -q -E "^(ERROR|FAIL)" $(GATE_BUILD)/run.log \
	  && grep -q "^PASS gate_width_change" $(GATE_BUILD)/run.log \
	  || { echo "gatesim: failed, see $(GATE_BUILD)/run.log"; exit 1; }
