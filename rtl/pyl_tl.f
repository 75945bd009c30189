+incdir+rtl
rtl/pyl_tl_pkg.sv
rtl/pyl_tl_req_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_skid.sv
rtl/pyl_tl_req_fifo.sv
rtl/pyl_tl_req_arrive.sv
rtl/pyl_tl_req_cbuf.sv
rtl/pyl_tl_req_wr_ids.sv
rtl/pyl_tl_req_wr.sv
rtl/pyl_tl_req_rd.sv
rtl/pyl_tl_req_np.sv
rtl/pyl_tl_req_room.sv
rtl/pyl_tl_req_order.sv
rtl/pyl_tl_req_tags.sv
rtl/pyl_tl_req_cpl.sv
rtl/pyl_tl_req_cpl_wr.sv
rtl/pyl_tl_req_resp.sv
rtl/pyl_tl_req_resp_b.sv
rtl/pyl_tl_req.sv
rtl/pyl_tl_tx_queue.sv
rtl/pyl_tl_tx_credit.sv
rtl/pyl_tl_tx_format.sv
rtl/pyl_tl_tx.sv
rtl/pyl_tl_rx_cpl.sv
rtl/pyl_tl_rx_parser.sv
rtl/pyl_tl_rx_queue.sv
rtl/pyl_tl_rx_session.sv
rtl/pyl_tl_rx.sv
rtl/pyl_tl_cpl_wr.sv
rtl/pyl_tl_cpl_rd.sv
rtl/pyl_tl_cpl_bresp.sv
rtl/pyl_tl_cpl_emit.sv
rtl/pyl_tl_cpl.sv
rtl/pyl_tl_regs.sv
rtl/pyl_tl.sv
