-f rtl/pyl_link.f
+incdir+dv/tb
dv/tb/pyl_tb_fec_pkg.sv
dv/tb/pyl_tb_peer.sv
dv/peer/tb_peer.sv
formal/pyl_sva_rx_tracker.sv
formal/pyl_sva_retry.sv
