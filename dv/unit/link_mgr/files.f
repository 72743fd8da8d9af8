rtl/common/snz_pkg.sv
rtl/common/snz_sync_bit.sv
rtl/fec/snz_fec_pkg.sv
rtl/link_mgr/snz_link_pkg.sv
rtl/link_mgr/snz_link_sideband.sv
rtl/link_mgr/snz_link_fsm.sv
rtl/link_mgr/snz_link_apb.sv
rtl/link_mgr/snz_link_fec_regs.sv
rtl/link_mgr/snz_link_regs.sv
rtl/link_mgr/snz_link_lane_health.sv
rtl/link_mgr/snz_link_mgr.sv
dv/unit/link_mgr/tb_link_mgr.sv
