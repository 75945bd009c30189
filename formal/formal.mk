# =============================================================================
# formal.mk : SymbiYosys proofs and bound checker compile
# =============================================================================

FORMAL_DIR    := build/formal
FORMAL_PKG    := $(FORMAL_DIR)/pkg_small/pyl_pkg.sv
FORMAL_TL_PKG := $(FORMAL_DIR)/pkg_small_tl/pyl_tl_pkg.sv
FORMAL_JOBS   ?= $(shell nproc)
FORMAL_LINK   := rx_tracker retry
FORMAL_TL     := tl_req_fifo tl_tx_credit tl_rx_session
FORMAL_PROOFS := $(FORMAL_LINK) $(FORMAL_TL)

# Tasks of each harness, the deep ones assume invariants that the prove task shows
FORMAL_TASKS_rx_tracker    := prove full reach
FORMAL_TASKS_retry         := prove any_credit full reach
FORMAL_TASKS_tl_req_fifo   := prove4 prove3 prove1 reach
FORMAL_TASKS_tl_tx_credit  := prove bounded reach
FORMAL_TASKS_tl_rx_session := prove reach
FORMAL_DEEP_TASKS          := wrap deep

# Window of four flits over sixteen sequence numbers, credits modulo eight
FORMAL_SHRINK := -e 's/^(  localparam int unsigned SEQ_W +=) 10;/\1 4;/' \
                 -e 's/^(  localparam int unsigned WINDOW +=) 64;/\1 4;/' \
                 -e 's/^(  localparam int unsigned WIN_IDX_W +=) 6;/\1 2;/' \
                 -e 's/^(  localparam int unsigned CREDIT_W +=) 7;/\1 3;/' \
                 -e 's/^(  localparam int unsigned CREDITS_INIT +=) 64;/\1 4;/' \
                 -e 's/^(  localparam int unsigned NAK_W +=) 7;/\1 3;/'

# Quiet time and credit-update bound of four cycles, widths as shipped
FORMAL_TL_SHRINK := -e 's/^(  localparam int unsigned QUIET_CYCLES +=) 1024;/\1 4;/' \
                    -e 's/^(  localparam int unsigned CREDIT_BOUND +=) 16;/\1 4;/'

# Unit benches that run the layer's bound checkers, and the tests they run
FORMAL_SVA_BENCHES      := tl_req tl_tx tl_rx
FORMAL_SVA_FILE_tl_req  := formal/pyl_sva_tl_req_fifo.sv
FORMAL_SVA_FILE_tl_tx   := formal/pyl_sva_tl_tx_credit.sv
FORMAL_SVA_FILE_tl_rx   := formal/pyl_sva_tl_rx_session.sv
FORMAL_SVA_TESTS_tl_req := split_chunk_random session_end_midtraffic reset_midtraffic
FORMAL_SVA_TESTS_tl_tx  := random_mix credit_updates init session_end reset_midtraffic
FORMAL_SVA_TESTS_tl_rx  := rx_random rx_session rx_enable rx_reset rx_enable_quiet
FORMAL_SVA_FLAGS        := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
                           --x-assign unique --x-initial unique -Irtl -Idv/tb -j 2

# The receiver bench's C++ takes many minutes to optimize, as in make test
FORMAL_SVA_OPT_tl_req   := -O1
FORMAL_SVA_OPT_tl_tx    := -O1
FORMAL_SVA_OPT_tl_rx    := -O0

.PHONY: formal formal-deep formal-sva $(addprefix formal-,$(FORMAL_PROOFS)) \
        $(addprefix formal-deep-,$(FORMAL_LINK)) $(addprefix formal-sva-,$(FORMAL_SVA_BENCHES))

formal: formal-sva $(addprefix formal-sva-,$(FORMAL_SVA_BENCHES)) $(addprefix formal-,$(FORMAL_PROOFS))

# Sequence wrap cover and 80-cycle bounded runs, outside CI
formal-deep: $(addprefix formal-deep-,$(FORMAL_LINK))

# Every constant must be replaced, or the small proofs would run at full size
$(FORMAL_PKG): rtl/pyl_pkg.sv
	mkdir -p $(@D)
	sed -E $(FORMAL_SHRINK) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 6

$(FORMAL_TL_PKG): rtl/pyl_tl_pkg.sv
	mkdir -p $(@D)
	sed -E $(FORMAL_TL_SHRINK) $< > $@
	test $$(diff $< $@ | grep -c '^>') -eq 2

# sby exits non-zero when any task fails, is undecided or times out
formal-rx_tracker formal-retry: formal-%: $(FORMAL_PKG)
	sby -f -j $(FORMAL_JOBS) --prefix $(FORMAL_DIR)/$* formal/pyl_fv_$*.sby $(FORMAL_TASKS_$*)

$(addprefix formal-,$(FORMAL_TL)): formal-%: $(FORMAL_TL_PKG)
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
	verilator --lint-only -Wno-fatal -Irtl -Mdir $(FORMAL_DIR)/sva rtl/pyl_tl_req_fifo.sv \
	  formal/pyl_sva_tl_req_fifo.sv --top-module pyl_tl_req_fifo
	verilator --lint-only -Wno-fatal -Irtl -Mdir $(FORMAL_DIR)/sva rtl/pyl_tl_pkg.sv \
	  rtl/pyl_tl_tx_credit.sv formal/pyl_sva_tl_tx_credit.sv --top-module pyl_tl_tx_credit
	verilator --lint-only -Wno-fatal -Irtl -Mdir $(FORMAL_DIR)/sva rtl/pyl_tl_pkg.sv \
	  rtl/pyl_tl_rx_session.sv formal/pyl_sva_tl_rx_session.sv --top-module pyl_tl_rx_session

# The unit bench is built again with its checker bound in, and each listed test
# must pass with no assertion or assumption of the checker failing
$(addprefix formal-sva-,$(FORMAL_SVA_BENCHES)): formal-sva-%:
	mkdir -p $(FORMAL_DIR)/sva_$*
	verilator $(FORMAL_SVA_FLAGS) -CFLAGS $(FORMAL_SVA_OPT_$*) --top-module tb_$* \
	  -f dv/unit/$*/tb.f $(FORMAL_SVA_FILE_$*) \
	  -Mdir $(FORMAL_DIR)/sva_$*/obj -o sim > $(FORMAL_DIR)/sva_$*/build.log
	set -e; for test in $(FORMAL_SVA_TESTS_$*); do \
	  args=$$(awk -v name=$$test '$$1 == name { $$1 = ""; print }' dv/unit/$*/tests.txt); \
	  test -n "$$args"; \
	  $(FORMAL_DIR)/sva_$*/obj/sim +verilator+rand+reset+2 +verilator+seed+1 $$args \
	    > $(FORMAL_DIR)/sva_$*/$$test.log 2>&1; \
	  grep -q "^PASS $$test" $(FORMAL_DIR)/sva_$*/$$test.log; \
	  if grep -E "%Error|assertion .* failed|assumption .* failed" $(FORMAL_DIR)/sva_$*/$$test.log; then \
	    exit 1; \
	  fi; \
	  echo "PASS $* $$test with its checker"; \
	done
