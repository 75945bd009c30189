+incdir+rtl
+incdir+dv/tb
rtl/pyl_tl_pkg.sv
rtl/pyl_tl_req_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_tl_req_fifo.sv
rtl/pyl_tl_req_arrive.sv
rtl/pyl_tl_req_wr_ids.sv
rtl/pyl_tl_req_wr.sv
rtl/pyl_tl_req_rd.sv
rtl/pyl_tl_req_np.sv
rtl/pyl_tl_req_room.sv
rtl/pyl_tl_req_order.sv
rtl/pyl_tl_req_tags.sv
rtl/pyl_tl_req_cpl.sv
rtl/pyl_tl_req_cpl_wr.sv
rtl/pyl_tl_req_cbuf.sv
rtl/pyl_tl_req_resp.sv
rtl/pyl_tl_req_resp_b.sv
rtl/pyl_tl_req.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/tl_req/tb_tl_req.sv
