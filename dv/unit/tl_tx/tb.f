+incdir+rtl
+incdir+dv/tb
rtl/pyl_tl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_ram_1p.sv
rtl/pyl_tl_tx_queue.sv
rtl/pyl_tl_tx_credit.sv
rtl/pyl_tl_tx_format.sv
rtl/pyl_tl_tx.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/tl_tx/tb_tl_tx.sv
