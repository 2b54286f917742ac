+incdir+rtl
+define+KAY_RAM_MACROS
rtl/kay_ram_1r1w.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_32x46.v
dv/unit/ram/tb_ram.sv
