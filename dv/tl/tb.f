+incdir+rtl
+incdir+dv/tb
+incdir+dv/tl
-f rtl/pyl_tl.f
dv/tl/pyl_tb_tl_pkg.sv
dv/tl/pyl_tb_tl_stream.sv
dv/tl/pyl_tb_tl_mgr.sv
dv/tl/pyl_tb_tl_mem.sv
dv/tl/pyl_tb_tl_monitor.sv
dv/tl/pyl_tb_tl_apb.sv
dv/tb/pyl_tb_watchdog.sv
dv/tl/tb_tl.sv
