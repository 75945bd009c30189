# =============================================================================
# pyl_fv_tl_rx_session.sby : Session handshake proofs of the receiver
# =============================================================================

# The small package shortens the quiet time after reset and the credit-update
# bound to four cycles. Widths are those of the shipped package.
#
#   Task    Target       Engine        Result
#   prove   make formal  abc pdr       unbounded
#   reach   make formal  smtbmc yices  covers within 20 cycles
#
# The peer is assumed to send inits at least four cycles apart and to answer
# only an opening init of this end. The answer bound of one cycle does not count
# the cycles in which an init of this end waits for the transmitter, because
# that init reaches the peer after the peer's own and serves as the answer.

[tasks]
prove
reach

[options]
prove:  mode prove
prove:  timeout 600
reach:  mode cover
reach:  depth 20
reach:  timeout 600
multiclock off

[engines]
prove:  abc pdr
reach:  smtbmc yices

[script]
read_slang -DSYNTHESIS pyl_tl_pkg.sv pyl_tl_rx_session.sv pyl_fv_tl_rx_session.sv --top pyl_fv_tl_rx_session
prep -top pyl_fv_tl_rx_session
prove:  chformal -cover -remove
reach:  chformal -assert2assume

[files]
build/formal/pkg_small_tl/pyl_tl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_tl_rx_session.sv
formal/pyl_fv_tl_rx_session.sv
