+incdir+rtl
+incdir+dv/tb
rtl/pyl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_tx_packer.sv
rtl/pyl_rx_unpacker.sv
dv/tb/pyl_tb_scoreboard.sv
dv/tb/pyl_tb_axis_src.sv
dv/tb/pyl_tb_axis_sink.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/packer/tb_packer.sv
