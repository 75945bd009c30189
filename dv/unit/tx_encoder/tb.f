+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_fec_pkg.sv
rtl/pyl_skid.sv
rtl/pyl_tx_encoder.sv
dv/unit/tx_encoder/tb_tx_encoder.sv
