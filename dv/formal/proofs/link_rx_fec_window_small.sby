# FEC receive window at the small build's RETRY_DEPTH 64, unbounded by k-induction
# (depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_link_rx_fec_window_fv -G RETRY_DEPTH=64 snz_pkg.sv snz_fec_pkg.sv snz_link_rx_fec_search.sv snz_link_rx_fec_window.sv snz_link_rx_fec_window_sva.sv snz_link_rx_fec_window_fv.sv
prep -top snz_link_rx_fec_window_fv

[files]
rtl/common/snz_pkg.sv
rtl/fec/snz_fec_pkg.sv
rtl/link_rx/snz_link_rx_fec_search.sv
rtl/link_rx/snz_link_rx_fec_window.sv
dv/formal/sva/snz_link_rx_fec_window_sva.sv
dv/formal/proofs/snz_link_rx_fec_window_fv.sv
