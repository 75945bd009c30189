# =============================================================================
# Makefile : Poissy-LL build, lint and test targets
# =============================================================================

SHELL       := /bin/bash
PYTHON      ?= python3
BUILD       ?= build
JOBS        ?= $(shell nproc)
TOP         := pyl_link
FILELIST    := rtl/pyl_link.f
TL_TOP      := pyl_tl
TL_FILELIST := rtl/pyl_tl.f
MACRO_MODELS := syn/models/pyl_asap7_macros.f

.PHONY: all lint lint-verilator lint-slang test vectors regs-header elab model mutants clean

all: lint test elab

# =============================================================================
# Lint, both shipped builds
# =============================================================================
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f $(FILELIST) --top-module $(TOP)
	verilator --lint-only -Wall -Irtl -DPYL_ASAP7_MACROS rtl/lint/waivers.vlt \
	  -f $(MACRO_MODELS) -f $(FILELIST) --top-module $(TOP)
	verilator --lint-only -Wall -Irtl rtl/lint/waivers.vlt -f $(TL_FILELIST) --top-module $(TL_TOP)
	verilator --lint-only -Wall -Irtl -DPYL_ASAP7_MACROS rtl/lint/waivers.vlt \
	  -f $(MACRO_MODELS) -f $(TL_FILELIST) --top-module $(TL_TOP)

lint-slang:
	slang -Irtl -f $(FILELIST) --top $(TOP) -Werror
	slang -Irtl -DPYL_ASAP7_MACROS -f $(MACRO_MODELS) -f $(FILELIST) --top $(TOP) -Werror
	slang -Irtl -f $(TL_FILELIST) --top $(TL_TOP) -Werror
	slang -Irtl -DPYL_ASAP7_MACROS -f $(MACRO_MODELS) -f $(TL_FILELIST) --top $(TL_TOP) -Werror

# =============================================================================
# Tests
# =============================================================================
vectors:
	$(PYTHON) dv/scripts/gen_vectors.py

# Register headers against the specifications' maps, built with the C compiler
regs-header:
	mkdir -p $(BUILD)/sw
	$(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(BUILD)/sw/pyl_regs_check dv/sw/pyl_regs_check.c
	$(BUILD)/sw/pyl_regs_check sw/pyl_regs.h
	$(CC) -std=c99 -Wall -Wextra -Werror -Isw -o $(BUILD)/sw/pyl_tl_regs_check dv/sw/pyl_tl_regs_check.c
	$(BUILD)/sw/pyl_tl_regs_check sw/pyl_tl_regs.h

test: vectors regs-header
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD)/test $(BENCHES)

test-nightly: vectors
	$(PYTHON) dv/scripts/run_tests.py --build $(BUILD)/test --tags nightly $(BENCHES)

# =============================================================================
# Elaboration check
# =============================================================================
elab:
	mkdir -p $(BUILD)/elab
	ELAB_TOP=$(TOP) yosys -q -l $(BUILD)/elab/$(TOP).log -c syn/elab.tcl
	ELAB_TOP=$(TL_TOP) yosys -q -l $(BUILD)/elab/$(TL_TOP).log -c syn/elab.tcl

# =============================================================================
# Coverage of the RTL over every test
# =============================================================================
include dv/coverage.mk

# =============================================================================
# Proofs of the retry controller and the tracker
# =============================================================================
include formal/formal.mk

# =============================================================================
# Mutants, one-line deliberate test bugs applied to copies of the RTL
# =============================================================================
MUTANT_UNITS ?= tx_packer rx_unpacker retry link_ctrl tx_encoder lane rx_decoder rx_tracker \
                regs pwr_mgr tl_req tl_tx tl_rx tl_cpl tl_regs

mutants:
	$(PYTHON) dv/scripts/mutants.py run --jobs $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )) $(MUTANT_UNITS)

# =============================================================================
# Model check, outside CI
# =============================================================================
include model/model.mk

# =============================================================================
# Synthesis and layout on ASAP7, outside CI
# =============================================================================
include syn/syn.mk

# =============================================================================
# Gate-level simulation of the synthesized netlist, outside CI
# =============================================================================
include dv/gate/gate.mk

clean:
	rm -rf $(BUILD)
