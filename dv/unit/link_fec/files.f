-LDFLAGS -lz
+incdir+dv/unit/link_fec
rtl/common/snz_pkg.sv
rtl/common/snz_out_of_reset.sv
rtl/common/snz_crc32_table_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/common/snz_ram_2p.sv
rtl/common/snz_crc32.sv
rtl/fec/snz_fec_pkg.sv
rtl/fec/snz_fec_enc.sv
rtl/fec/snz_fec_dec.sv
rtl/link_tx/snz_link_tx_fec_replay.sv
rtl/link_tx/snz_link_tx_fec.sv
rtl/link_rx/snz_link_rx_fec_pkg.sv
rtl/link_rx/snz_link_rx_fec_search.sv
rtl/link_rx/snz_link_rx_fec_window.sv
rtl/link_rx/snz_link_rx_fec.sv
dv/formal/sva/snz_link_rx_fec_window_sva.sv
dv/tb/snz_tb_crc.c
dv/tb/snz_tb_fec.c
dv/unit/link_fec/tb_link_fec.sv
