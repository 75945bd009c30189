# =============================================================================
# pyl_fv_retry.sby : Retry window, credit, retire and NAK progress proofs
# =============================================================================

# Bounded proofs. The small tasks run a window of four flits over sixteen
# sequence numbers, the full task the shipped package. The any_credit task
# drops the assumption that the peer's credit count only moves forward.

[tasks]
full
count      small
retire     small
nak        small
any_credit small
reach      small

[options]
~reach: mode bmc
multiclock off
full:       depth 17
count:      depth 30
retire:     depth 30
nak:        depth 30
any_credit: depth 12
reach:      mode cover
reach:      depth 30

[engines]
~reach: abc bmc3
reach:  smtbmc bitwuzla

[script]
any_credit: read_slang -DSYNTHESIS -DPYL_FV_ANY_CREDIT pyl_pkg.sv pyl_fv_ram_1p.sv pyl_retry_pick.sv pyl_retry.sv pyl_fv_retry.sv --top pyl_fv_retry
~any_credit: read_slang -DSYNTHESIS pyl_pkg.sv pyl_fv_ram_1p.sv pyl_retry_pick.sv pyl_retry.sv pyl_fv_retry.sv --top pyl_fv_retry
prep -top pyl_fv_retry
count:      chformal -assert -remove c:ap_* c:ap_window c:ap_credit c:ap_seq %u %u %d
retire:     chformal -assert -remove c:ap_* c:ap_retire c:ap_empty c:ap_retx_live %u %u %d
nak:        chformal -assert -remove c:ap_* c:ap_nak_progress %d
any_credit: chformal -assert -remove c:ap_* c:ap_credit %d

[files]
full:  rtl/pyl_pkg.sv
small: build/formal/pkg_small/pyl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_retry_pick.sv
rtl/pyl_retry.sv
formal/pyl_fv_ram_1p.sv
formal/pyl_fv_retry.sv
