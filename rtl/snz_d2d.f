rtl/common/snz_pkg.sv
rtl/common/snz_out_of_reset.sv
rtl/common/snz_crc32_table_pkg.sv
rtl/common/snz_sync_bit.sv
rtl/common/snz_ram_1p.sv
rtl/common/snz_ram_2p.sv
rtl/common/snz_crc32.sv
rtl/fec/snz_fec_pkg.sv
rtl/fec/snz_fec_enc.sv
rtl/fec/snz_fec_dec.sv
rtl/cxs_ingress/snz_cxs_ingress_activation.sv
rtl/cxs_ingress/snz_cxs_ingress_decode.sv
rtl/cxs_ingress/snz_cxs_ingress_queue.sv
rtl/cxs_ingress/snz_cxs_ingress.sv
rtl/cxs_egress/snz_cxs_egress.sv
rtl/packer/snz_packer_table.sv
rtl/packer/snz_packer_credit.sv
rtl/packer/snz_packer_deficit.sv
rtl/packer/snz_packer_xbar.sv
rtl/packer/snz_packer.sv
rtl/link_tx/snz_link_tx.sv
rtl/link_tx/snz_link_tx_fec_replay.sv
rtl/link_tx/snz_link_tx_fec.sv
rtl/link_rx/snz_link_rx.sv
rtl/link_rx/snz_link_rx_fec_pkg.sv
rtl/link_rx/snz_link_rx_fec_search.sv
rtl/link_rx/snz_link_rx_fec_window.sv
rtl/link_rx/snz_link_rx_fec.sv
rtl/unpacker/snz_unpacker_stream.sv
rtl/unpacker/snz_unpacker.sv
rtl/lane/snz_lane_pkg.sv
rtl/lane/snz_lane_shift.sv
rtl/lane/snz_lane_tx.sv
rtl/lane/snz_lane_align.sv
rtl/lane/snz_lane_rx.sv
rtl/lane/snz_lane_prbs_check.sv
rtl/lane/snz_lane.sv
rtl/link_mgr/snz_link_pkg.sv
rtl/link_mgr/snz_link_sideband.sv
rtl/link_mgr/snz_link_fsm.sv
rtl/link_mgr/snz_link_apb.sv
rtl/link_mgr/snz_link_fec_regs.sv
rtl/link_mgr/snz_link_regs.sv
rtl/link_mgr/snz_link_lane_health.sv
rtl/link_mgr/snz_link_mgr.sv
rtl/top/snz_d2d_top.sv
