# =============================================================================
# pyl_fv_tl_tx_credit.sby : Peer credit, clearing and control message proofs
# =============================================================================

# The small package shortens the credit-update bound and the quiet time to four
# cycles. Credit widths are those of the shipped package.
#
#   Task     Target       Engine        Result
#   prove    make formal  abc pdr       unbounded, every ap_* but two
#   bounded  make formal  abc bmc3      bounded at 20 cycles, ap_ctrl_hold, ap_credit_owed
#   reach    make formal  smtbmc yices  covers within 12 cycles
#
# pdr leaves ap_ctrl_hold and ap_credit_owed undecided after ten minutes, so
# they are checked to a bound only. The peer is assumed to grant at most 255
# headers and 2,048 data slots and to free only what it holds. Its grants
# arrive only while the session is down or with its end, and the arbiter
# starts at most one message a cycle within the credits offered.

[tasks]
prove   small
bounded small
reach   small

[options]
prove:    mode prove
prove:    timeout 900
bounded:  mode bmc
bounded:  depth 20
bounded:  timeout 900
reach:    mode cover
reach:    depth 12
reach:    timeout 900
multiclock off

[engines]
prove:    abc pdr
bounded:  abc bmc3
reach:    smtbmc yices

[script]
read_slang -DSYNTHESIS pyl_tl_pkg.sv pyl_tl_tx_credit.sv pyl_fv_tl_tx_credit.sv --top pyl_fv_tl_tx_credit
prep -top pyl_fv_tl_tx_credit
prove:    chformal -cover -remove
prove:    chformal -assert -remove c:ap_ctrl_hold c:ap_credit_owed
bounded:  chformal -cover -remove
bounded:  chformal -assert -remove c:ap_avail_bound c:ap_avail_exact c:ap_cleared
bounded:  chformal -assert -remove c:ap_init_fields c:ap_init_offered c:ap_credit_fields c:ap_credit_session
reach:    chformal -assert2assume

[files]
small: build/formal/pkg_small_tl/pyl_tl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_tl_tx_credit.sv
formal/pyl_fv_tl_tx_credit.sv
