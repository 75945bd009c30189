+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_fec_pkg.sv
rtl/pyl_lane_rx.sv
rtl/pyl_rx_decoder.sv
dv/unit/rx_decoder/tb_rx_decoder.sv
