rtl/common/snz_pkg.sv
rtl/cxs_egress/snz_cxs_egress.sv
dv/unit/cxs_egress/tb_cxs_egress.sv
dv/formal/sva/snz_cxs_egress_sva.sv
