+incdir+rtl
+incdir+dv/tb
rtl/pyl_tl_pkg.sv
rtl/pyl_tl_regs.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/tl_regs/tb_tl_regs.sv
