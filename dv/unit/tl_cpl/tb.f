+incdir+rtl
+incdir+dv/tb
rtl/pyl_tl_pkg.sv
rtl/pyl_clk_gate.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
rtl/pyl_skid.sv
rtl/pyl_tl_cpl_wr.sv
rtl/pyl_tl_cpl_rd.sv
rtl/pyl_tl_cpl_bresp.sv
rtl/pyl_tl_cpl_emit.sv
rtl/pyl_tl_cpl.sv
dv/tb/pyl_tb_watchdog.sv
dv/unit/tl_cpl/tb_tl_cpl.sv
