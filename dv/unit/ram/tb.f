+incdir+rtl
+define+PYL_ASAP7_MACROS
syn/models/fakeram7_256x256.sv
syn/models/fakeregfile_128x64.sv
rtl/pyl_ram_1p.sv
rtl/pyl_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
