-LDFLAGS -lz
+incdir+dv/tb
+incdir+dv/tests
dv/tb/snz_tb_if.sv
dv/tb/snz_tb_pkg.sv
dv/tb/tb_selftest.sv
dv/tb/snz_tb_crc.c
dv/tb/snz_tb_fec.c
