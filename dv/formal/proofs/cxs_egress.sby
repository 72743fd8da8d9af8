# Egress credits, small build (256-bit CXS data), unbounded by PDR
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_cxs_egress_fv snz_pkg.sv snz_cxs_egress.sv snz_cxs_egress_sva.sv snz_cxs_egress_fv.sv
prep -top snz_cxs_egress_fv

[files]
rtl/common/snz_pkg.sv
rtl/cxs_egress/snz_cxs_egress.sv
dv/formal/sva/snz_cxs_egress_sva.sv
dv/formal/proofs/snz_cxs_egress_fv.sv
