# Number wrap goals of the FEC receive window harness, RETRY_DEPTH 32, clocks
# 512 to 518, with in-order traffic assumed up to number 500
[options]
mode cover
skip 512
depth 518

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_link_rx_fec_window_fv -G WRAP_GOALS=1 snz_pkg.sv snz_fec_pkg.sv snz_link_rx_fec_search.sv snz_link_rx_fec_window.sv snz_link_rx_fec_window_sva.sv snz_link_rx_fec_window_fv.sv
prep -top snz_link_rx_fec_window_fv

[files]
rtl/common/snz_pkg.sv
rtl/fec/snz_fec_pkg.sv
rtl/link_rx/snz_link_rx_fec_search.sv
rtl/link_rx/snz_link_rx_fec_window.sv
dv/formal/sva/snz_link_rx_fec_window_sva.sv
dv/formal/proofs/snz_link_rx_fec_window_fv.sv
