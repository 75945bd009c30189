# =============================================================================
# formal.mk : SymbiYosys proofs and bound checker compile
# =============================================================================

FORMAL_DIR    := build/formal
FORMAL_PKG    := $(FORMAL_DIR)/pkg_small/pyl_pkg.sv
FORMAL_JOBS   ?= $(shell nproc)
FORMAL_PROOFS := rx_tracker retry

# Tasks of each harness, the deep ones assume invariants that the prove task shows
FORMAL_TASKS_rx_tracker := prove full reach
FORMAL_TASKS_retry      := prove any_credit full reach
FORMAL_DEEP_TASKS       := wrap deep

# Window of four flits over sixteen sequence numbers, credits modulo eight
FORMAL_SHRINK := -e 's/^(  localparam int unsigned SEQ_W +=) 10;/\1 4;/' \
                 -e 's/^(  localparam int unsigned WINDOW +=) 64;/\1 4;/' \
                 -e 's/^(  localparam int unsigned WIN_IDX_W +=) 6;/\1 2;/' \
                 -e 's/^(  localparam int unsigned CREDIT_W +=) 7;/\1 3;/' \
                 -e 's/^(  localparam int unsigned CREDITS_INIT +=) 64;/\1 4;/' \
                 -e 's/^(  localparam int unsigned NAK_W +=) 7;/\1 3;/'

.PHONY: formal formal-deep formal-sva $(addprefix formal-,$(FORMAL_PROOFS)) \
        $(addprefix formal-deep-,$(FORMAL_PROOFS))

formal: formal-sva $(addprefix formal-,$(FORMAL_PROOFS))

# Sequence wrap cover and 80-cycle bounded runs, outside CI
formal-deep: $(addprefix formal-deep-,$(FORMAL_PROOFS))

# Every constant must be replaced, or the small proofs would run at full size
$(FORMAL_PKG): rtl/pyl_pkg.sv
	mkdir -p $(@D)
	sed -E $(FORMAL_SHRINK) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 6

# sby exits non-zero when any task fails, is undecided or times out
formal-rx_tracker formal-retry: formal-%: $(FORMAL_PKG)
	sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$* formal/pyl_fv_$*.sby $(FORMAL_TASKS_$*)

formal-deep-rx_tracker formal-deep-retry: formal-deep-%: formal-%
	sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$* formal/pyl_fv_$*.sby $(FORMAL_DEEP_TASKS)

# Bound checkers elaborate against their units, warnings of the units are their own
formal-sva:
	mkdir -p $(FORMAL_DIR)/sva
	verilator --lint-only -Wno-fatal -Irtl -Mdir $(FORMAL_DIR)/sva rtl/pyl_pkg.sv rtl/pyl_ram_1r1w.sv \
	  rtl/pyl_rx_tracker.sv formal/pyl_sva_rx_tracker.sv --top-module pyl_rx_tracker
	verilator --lint-only -Wno-fatal -Irtl -Mdir $(FORMAL_DIR)/sva rtl/pyl_pkg.sv rtl/pyl_ram_1p.sv \
	  rtl/pyl_retry_pick.sv rtl/pyl_retry.sv formal/pyl_sva_retry.sv --top-module pyl_retry
