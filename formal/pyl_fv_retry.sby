# =============================================================================
# pyl_fv_retry.sby : Retry window, credit, retire and NAK progress proofs
# =============================================================================

# The small tasks run a window of four flits over sixteen sequence numbers with
# credits modulo eight, the full task the shipped package. The replay RAM keeps
# only the type and sequence of each header row. The ap_* properties hold with
# the ai_* invariants on the unit's state, which make them inductive.
#
#   Task        Target            Engine        Result
#   prove       make formal       smtbmc yices  unbounded, k-induction at k = 4
#   any_credit  make formal       smtbmc yices  unbounded, backward credit counts
#   full        make formal       abc bmc3      bounded at 17 cycles, ap_* only
#   reach       make formal       smtbmc yices  covers within 30 cycles
#   wrap        make formal-deep  smtbmc yices  wrap with full window at step 66
#   deep        make formal-deep  abc bmc3      bounded at 80 cycles, ai_* assumed
#
# The shipped size is not proved unbounded. k-induction with the same
# invariants ran 18 minutes there without an answer, and its 17 cycles reach no
# sequence wrap. The NAK bound assumes that no other NAK, timeout or retrain
# replay arrives while the watched flit waits. wrap and deep assume the ai_*
# invariants, so they are run only after prove has passed.

[tasks]
prove      small induct
any_credit small induct
full
reach      small
wrap       small
deep       small

[options]
induct:     mode prove
induct:     depth 4
induct:     timeout 300
full:       mode bmc
full:       depth 17
full:       timeout 900
deep:       mode bmc
deep:       depth 80
deep:       timeout 900
reach:      mode cover
reach:      depth 30
reach:      timeout 600
wrap:       mode cover
# The wrap takes 17 flits of four cycles, earlier steps are not checked
wrap:       depth 80
wrap:       skip 62
wrap:       timeout 3600
multiclock off

[engines]
induct:     smtbmc yices
full:       abc bmc3
deep:       abc bmc3
reach:      smtbmc yices
wrap:       smtbmc yices

[script]
any_credit: read_slang -DSYNTHESIS -DPYL_FV_ANY_CREDIT pyl_pkg.sv pyl_fv_ram_1p.sv pyl_retry_pick.sv pyl_retry.sv pyl_fv_retry.sv --top pyl_fv_retry
~any_credit: read_slang -DSYNTHESIS pyl_pkg.sv pyl_fv_ram_1p.sv pyl_retry_pick.sv pyl_retry.sv pyl_fv_retry.sv --top pyl_fv_retry
full:       chformal -assert -remove c:ai_*
prep -top pyl_fv_retry
induct:     chformal -cover -remove
full:       chformal -cover -remove
deep:       chformal -assert2assume c:ai_*
deep:       chformal -cover -remove
reach:      chformal -cover -remove c:cp_wrap_full
reach:      chformal -assert2assume
wrap:       chformal -cover -remove c:cp_* c:cp_wrap_full %d
wrap:       chformal -assert2assume

[files]
full:  rtl/pyl_pkg.sv
small: build/formal/pkg_small/pyl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_retry_pick.sv
rtl/pyl_retry.sv
formal/pyl_fv_ram_1p.sv
formal/pyl_fv_retry.sv
