# =============================================================================
# pyl_fv_tl_req_fifo.sby : Requester FIFO order, full and empty proofs
# =============================================================================

# The harness keeps a reference queue of 4-bit entries. Depths 1, 3 and 4 cover
# the single entry, a depth that is not a power of two, and the default.
#
#   Task    Target       Engine     Result
#   prove4  make formal  abc pdr    unbounded, depth 4
#   prove3  make formal  abc pdr    unbounded, depth 3
#   prove1  make formal  abc pdr    unbounded, depth 1
#   reach   make formal  smtbmc     covers within 12 cycles, depth 4

[tasks]
prove4 prove depth4
prove3 prove depth3
prove1 prove depth1
reach  depth4

[options]
prove:  mode prove
prove:  timeout 300
reach:  mode cover
reach:  depth 12
reach:  timeout 300
multiclock off

[engines]
prove:  abc pdr
reach:  smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS -G DEPTH=4 pyl_tl_req_fifo.sv pyl_fv_tl_req_fifo.sv --top pyl_fv_tl_req_fifo
depth3: read_slang -DSYNTHESIS -G DEPTH=3 pyl_tl_req_fifo.sv pyl_fv_tl_req_fifo.sv --top pyl_fv_tl_req_fifo
depth1: read_slang -DSYNTHESIS -G DEPTH=1 pyl_tl_req_fifo.sv pyl_fv_tl_req_fifo.sv --top pyl_fv_tl_req_fifo
prep -top pyl_fv_tl_req_fifo
prove:  chformal -cover -remove

[files]
rtl/pyl_assert.svh
rtl/pyl_tl_req_fifo.sv
formal/pyl_fv_tl_req_fifo.sv
