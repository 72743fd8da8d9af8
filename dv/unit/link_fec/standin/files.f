-LDFLAGS -lz
+incdir+dv/unit/link_fec
rtl/common/snz_pkg.sv
rtl/common/snz_out_of_reset.sv
rtl/fec/snz_fec_pkg.sv
rtl/fec/snz_fec_enc.sv
rtl/fec/snz_fec_dec.sv
dv/unit/link_fec/standin/standin_tx.sv
dv/unit/link_fec/standin/standin_rx.sv
dv/tb/snz_tb_crc.c
dv/tb/snz_tb_fec.c
dv/unit/link_fec/tb_link_fec.sv
