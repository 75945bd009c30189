# =============================================================================
# pyl_fv_rx_tracker.sby : Receive tracker hand-off, ACK and credit proofs
# =============================================================================

# The small tasks run a window of four flits over sixteen sequence numbers with
# credits modulo eight, the full task the shipped package. The flit buffer keeps
# only the sequence tag of each row. The ap_* properties hold with the ai_*
# invariants on the unit's state, which make them inductive.
#
#   Task    Target            Engine        Result
#   prove   make formal       smtbmc yices  unbounded, k-induction at k = 4
#   full    make formal       abc bmc3      bounded at 19 cycles, ap_* only
#   reach   make formal       smtbmc yices  covers within 30 cycles
#   wrap    make formal-deep  smtbmc yices  wrap with every entry owed at step 66
#   deep    make formal-deep  abc bmc3      bounded at 80 cycles, ai_* assumed
#
# The shipped size is not proved unbounded, and its 19 cycles reach no sequence
# wrap. The decoder is assumed to hold its flit between verdicts at least four
# cycles apart, and the unpacker to signal done only for a flit it was handed.
# wrap and deep assume the ai_* invariants, so they are run only after prove
# has passed.

[tasks]
prove small
full
reach small
wrap  small
deep  small

[options]
prove:  mode prove
prove:  depth 4
prove:  timeout 600
full:   mode bmc
full:   depth 19
full:   timeout 900
deep:   mode bmc
deep:   depth 80
deep:   timeout 900
reach:  mode cover
reach:  depth 30
reach:  timeout 600
wrap:   mode cover
# The wrap takes 17 flits of four cycles, earlier steps are not checked
wrap:   depth 80
wrap:   skip 62
wrap:   timeout 3600
multiclock off

[engines]
prove:  smtbmc yices
full:   abc bmc3
deep:   abc bmc3
reach:  smtbmc yices
wrap:   smtbmc yices

[script]
read_slang -DSYNTHESIS pyl_pkg.sv pyl_fv_ram_1r1w.sv pyl_rx_tracker.sv pyl_fv_rx_tracker.sv --top pyl_fv_rx_tracker
full:   chformal -assert -remove c:ai_*
prep -top pyl_fv_rx_tracker
prove:  chformal -cover -remove
full:   chformal -cover -remove
deep:   chformal -assert2assume c:ai_*
deep:   chformal -cover -remove
reach:  chformal -cover -remove c:cp_wrap_full
reach:  chformal -assert2assume
wrap:   chformal -cover -remove c:cp_* c:cp_wrap_full %d
wrap:   chformal -assert2assume

[files]
full:  rtl/pyl_pkg.sv
small: build/formal/pkg_small/pyl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_rx_tracker.sv
formal/pyl_fv_ram_1r1w.sv
formal/pyl_fv_rx_tracker.sv
