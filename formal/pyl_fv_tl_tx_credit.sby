[tasks]
bmc
reach

[options]
bmc:    mode bmc
bmc:    depth 12
reach:  mode cover
reach:  depth 12
multiclock off

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS pyl_tl_pkg.sv pyl_tl_tx_credit.sv pyl_fv_tl_tx_credit.sv --top pyl_fv_tl_tx_credit
prep -top pyl_fv_tl_tx_credit
bmc:    chformal -cover -remove

[files]
rtl/pyl_assert.svh
rtl/pyl_tl_pkg.sv
rtl/pyl_tl_tx_credit.sv
formal/pyl_fv_tl_tx_credit.sv
