+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_lane_tx.sv
rtl/pyl_lane_rx.sv
dv/unit/lane/tb_lane.sv
