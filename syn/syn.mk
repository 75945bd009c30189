# =============================================================================
# syn.mk : Synthesis, timing and layout targets for ASAP7
# =============================================================================

SYN_BUILD    ?= $(abspath $(or $(BUILD),build)/syn)
SYN_CONFIG   := $(abspath syn/config.mk)
SYN_TIMING   := $(abspath syn/timing.tcl)
SYN_CORES    ?= $(shell nproc)
SYN_SECTIONS := cells setup_WC hold_WC setup_BC hold_BC units paths_WC registers_WC

# Units laid out alone, because the whole link is past 40,000 cells
PNR_TOPS     ?= pyl_tx_packer pyl_retry pyl_link_ctrl pyl_tx_encoder pyl_lane_tx \
                pyl_lane_rx pyl_rx_decoder pyl_rx_tracker pyl_rx_unpacker pyl_pwr_mgr \
                pyl_regs

# Flow call, with MAKEFLAGS cleared so that our own variables stay out of it
syn_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES) \
  DESIGN_NAME=$(1)

# Report of one design and stage, checked for every section
define syn_report
	rm -f $(SYN_BUILD)/$(1)_$(2).rpt
	$(call syn_flow,$(1)) run RUN_SCRIPT=$(SYN_TIMING) RUN_LOG_NAME_STEM=timing_$(2) \
	  TIMING_STAGE=$(2) TIMING_REPORT=$(SYN_BUILD)/$(1)_$(2).rpt
	for section in $(SYN_SECTIONS) $(3); do \
	  grep -q "^== $$section\$$" $(SYN_BUILD)/$(1)_$(2).rpt \
	    || { echo "$(1): section $$section missing from $(1)_$(2).rpt"; exit 1; }; \
	done
endef

.PHONY: synth synth-tl pnr syn-flow-check

syn-flow-check:
	@test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }

# =============================================================================
# Synthesis and timing of the whole design
# =============================================================================
synth: syn-flow-check
	mkdir -p $(SYN_BUILD)
	$(call syn_flow,pyl_link) synth
	$(call syn_report,pyl_link,synth,crossings)
	grep -q "^paths through a unit 0$$" $(SYN_BUILD)/pyl_link_synth.rpt \
	  || { echo "pyl_link: paths through a unit, see pyl_link_synth.rpt"; exit 1; }

# =============================================================================
# Synthesis and timing of the transaction layer
# =============================================================================
# SYN_TL_TOP names one of its units to time that unit alone. Paths through a
# sub-module are allowed inside a unit, so only the whole layer is checked for
# paths through a unit.
SYN_TL_TOP ?= pyl_tl

synth-tl: syn-flow-check
	mkdir -p $(SYN_BUILD)
	$(call syn_flow,$(SYN_TL_TOP)) synth
	$(call syn_report,$(SYN_TL_TOP),synth,crossings)
	test "$(SYN_TL_TOP)" != pyl_tl \
	  || grep -q "^paths through a unit 0$$" $(SYN_BUILD)/pyl_tl_synth.rpt \
	  || { echo "pyl_tl: paths through a unit, see pyl_tl_synth.rpt"; exit 1; }

# =============================================================================
# Layout, unit by unit, outside CI
# =============================================================================
pnr: syn-flow-check
	mkdir -p $(SYN_BUILD)
	failed=""; \
	for top in $(PNR_TOPS); do \
	  $(call syn_flow,$$top) finish \
	    && $(MAKE) --no-print-directory -f syn/syn.mk syn-pnr-report SYN_TOP=$$top \
	         SYN_BUILD=$(SYN_BUILD) FLOW_HOME=$(FLOW_HOME) \
	    || failed="$$failed $$top"; \
	done; \
	test -z "$$failed" || { echo "pnr failed:$$failed"; exit 1; }

.PHONY: syn-pnr-report
syn-pnr-report:
	$(call syn_report,$(SYN_TOP),final,layout)
	grep -q "^signoff clean" $(SYN_BUILD)/$(SYN_TOP)_final.rpt \
	  || { echo "$(SYN_TOP): layout not clean, see $(SYN_TOP)_final.rpt"; exit 1; }
