+incdir+rtl
rtl/pyl_pkg.sv
rtl/pyl_fec_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_skid.sv
rtl/pyl_tx_packer.sv
rtl/pyl_retry_pick.sv
rtl/pyl_retry.sv
rtl/pyl_link_ctrl.sv
rtl/pyl_tx_encoder.sv
rtl/pyl_lane_tx.sv
rtl/pyl_lane_rx.sv
rtl/pyl_rx_decoder.sv
rtl/pyl_rx_tracker.sv
rtl/pyl_rx_unpacker.sv
rtl/pyl_pwr_mgr_timer.sv
rtl/pyl_pwr_mgr_width.sv
rtl/pyl_pwr_mgr.sv
rtl/pyl_regs.sv
rtl/pyl_link.sv
