+incdir+rtl
+incdir+dv/tb
+incdir+dv/tl_sys
-f rtl/pyl_link.f
-f rtl/pyl_tl.f
dv/tb/pyl_tb_scoreboard.sv
dv/tb/pyl_tb_phy_channel.sv
dv/tb/pyl_tb_apb.sv
dv/tb/pyl_tb_watchdog.sv
dv/tl_sys/tb_tl_sys_pkg.sv
dv/tl_sys/tb_tl_sys_mgr.sv
dv/tl_sys/tb_tl_sys_mem.sv
dv/tl_sys/tb_tl_sys_mon.sv
dv/tl_sys/tb_tl_sys.sv
