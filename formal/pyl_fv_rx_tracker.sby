# =============================================================================
# pyl_fv_rx_tracker.sby : Receive tracker hand-off, ACK and credit proofs
# =============================================================================

# Bounded proofs. The small tasks run a window of four flits over sixteen
# sequence numbers, the full task the shipped package.

[tasks]
full
order  small
ack    small
credit small
buffer small
reach  small

[options]
~reach: mode bmc
multiclock off
full:   depth 19
order:  depth 26
ack:    depth 38
credit: depth 30
buffer: depth 26
reach:  mode cover
reach:  depth 30

[engines]
~reach: abc bmc3
reach:  smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS pyl_pkg.sv pyl_fv_ram_1r1w.sv pyl_rx_tracker.sv pyl_fv_rx_tracker.sv --top pyl_fv_rx_tracker
prep -top pyl_fv_rx_tracker
order:  chformal -assert -remove c:ap_* c:ap_up_* %d
ack:    chformal -assert -remove c:ap_* c:ap_ack_* %d
credit: chformal -assert -remove c:ap_* c:ap_credit_* %d
buffer: chformal -assert -remove c:ap_* c:ap_write_* c:ap_read_* %u %d

[files]
full:  rtl/pyl_pkg.sv
small: build/formal/pkg_small/pyl_pkg.sv
rtl/pyl_assert.svh
rtl/pyl_rx_tracker.sv
formal/pyl_fv_ram_1r1w.sv
formal/pyl_fv_rx_tracker.sv
