-LDFLAGS -lz
rtl/common/snz_pkg.sv
rtl/common/snz_out_of_reset.sv
rtl/common/snz_crc32_table_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/common/snz_crc32.sv
rtl/link_tx/snz_link_tx.sv
rtl/link_rx/snz_link_rx.sv
dv/unit/link/tb_link.sv
dv/unit/link/tb_link_crc.c
dv/formal/sva/snz_link_tx_sva.sv
dv/formal/sva/snz_link_rx_sva.sv
