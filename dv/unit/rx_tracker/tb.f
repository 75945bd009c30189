+incdir+rtl
+incdir+dv/tb
rtl/pyl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_rx_tracker.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/rx_tracker/tb_rx_tracker.sv
formal/pyl_sva_rx_tracker.sv
