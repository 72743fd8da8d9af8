# Receive acceptance order, RETRY_DEPTH 4, unbounded by k-induction (depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_link_rx_fv snz_pkg.sv snz_crc32_table_pkg.sv snz_crc32.sv snz_link_rx.sv snz_link_rx_sva.sv snz_link_rx_fv.sv
prep -top snz_link_rx_fv

[files]
rtl/common/snz_pkg.sv
rtl/common/snz_crc32_table_pkg.sv
rtl/common/snz_crc32.sv
rtl/link_rx/snz_link_rx.sv
dv/formal/sva/snz_link_rx_sva.sv
dv/formal/proofs/snz_link_rx_fv.sv
