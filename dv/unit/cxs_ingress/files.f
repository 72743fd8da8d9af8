rtl/common/snz_pkg.sv
rtl/common/snz_sync_bit.sv
rtl/cxs_ingress/snz_cxs_ingress_activation.sv
rtl/cxs_ingress/snz_cxs_ingress_decode.sv
rtl/cxs_ingress/snz_cxs_ingress_queue.sv
rtl/cxs_ingress/snz_cxs_ingress.sv
dv/unit/cxs_ingress/tb_cxs_ingress.sv
dv/formal/sva/snz_cxs_ingress_sva.sv
dv/formal/sva/snz_cxs_ingress_queue_sva.sv
