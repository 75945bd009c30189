+incdir+rtl
+incdir+dv/tb
+incdir+dv/top
-f rtl/pyl_link.f
dv/tb/pyl_tb_scoreboard.sv
dv/tb/pyl_tb_phy_channel.sv
dv/tb/pyl_tb_axis_src.sv
dv/tb/pyl_tb_axis_sink.sv
dv/tb/pyl_tb_apb.sv
dv/tb/pyl_tb_watchdog.sv
dv/top/tb_top.sv
formal/pyl_sva_rx_tracker.sv
formal/pyl_sva_retry.sv
