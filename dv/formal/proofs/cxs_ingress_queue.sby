# Ingress slot queue fill and takes, small build (256-bit CXS data, 80-slot
# queue), unbounded by PDR
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_cxs_ingress_fv snz_pkg.sv snz_sync_bit.sv snz_cxs_ingress_activation.sv snz_cxs_ingress_decode.sv snz_cxs_ingress_queue.sv snz_cxs_ingress.sv snz_cxs_ingress_queue_sva.sv snz_cxs_ingress_fv.sv
prep -top snz_cxs_ingress_fv

[files]
rtl/common/snz_pkg.sv
rtl/common/snz_sync_bit.sv
rtl/cxs_ingress/snz_cxs_ingress_activation.sv
rtl/cxs_ingress/snz_cxs_ingress_decode.sv
rtl/cxs_ingress/snz_cxs_ingress_queue.sv
rtl/cxs_ingress/snz_cxs_ingress.sv
dv/formal/sva/snz_cxs_ingress_queue_sva.sv
dv/formal/proofs/snz_cxs_ingress_fv.sv
