--x-assign unique
--x-initial unique
+incdir+dv/tb
+incdir+dv/tests
dv/tb/snz_tb_if.sv
dv/tb/snz_tb_pkg.sv
dv/tb/snz_tb_phy.sv
dv/tb/tb_top.sv
dv/tb/snz_tb_crc.c
dv/tb/snz_tb_fec.c
dv/formal/sva/snz_cxs_ingress_sva.sv
dv/formal/sva/snz_cxs_ingress_queue_sva.sv
dv/formal/sva/snz_cxs_egress_sva.sv
dv/formal/sva/snz_packer_sva.sv
dv/formal/sva/snz_link_tx_sva.sv
dv/formal/sva/snz_link_rx_sva.sv
dv/formal/sva/snz_link_rx_fec_window_sva.sv
dv/formal/sva/snz_unpacker_stream_sva.sv
