+incdir+rtl
+incdir+dv/tb
rtl/pyl_tl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_tl_rx_queue.sv
rtl/pyl_tl_rx_cpl.sv
rtl/pyl_tl_rx_parser.sv
rtl/pyl_tl_rx_session.sv
rtl/pyl_tl_rx.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/tl_rx/tb_tl_rx.sv
