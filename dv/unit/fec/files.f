-LDFLAGS -lz
+incdir+dv/tb
+incdir+dv/tests
dv/tb/snz_tb_if.sv
dv/tb/snz_tb_pkg.sv
dv/tb/snz_tb_crc.c
dv/tb/snz_tb_fec.c
rtl/common/snz_pkg.sv
rtl/common/snz_out_of_reset.sv
rtl/fec/snz_fec_pkg.sv
rtl/fec/snz_fec_enc.sv
rtl/fec/snz_fec_dec.sv
dv/unit/fec/tb_fec.sv
