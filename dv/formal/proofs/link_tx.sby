# Retry window, RETRY_DEPTH 4, unbounded by k-induction (depth 8)
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_link_tx_fv snz_pkg.sv snz_crc32_table_pkg.sv snz_ram_1p.sv snz_crc32.sv snz_link_tx.sv snz_fv_fakeram.sv snz_link_tx_sva.sv snz_link_tx_fv.sv
prep -top snz_link_tx_fv
setundef -undriven -anyseq

[files]
rtl/common/snz_pkg.sv
rtl/common/snz_crc32_table_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/common/snz_crc32.sv
rtl/link_tx/snz_link_tx.sv
dv/formal/proofs/snz_fv_fakeram.sv
dv/formal/sva/snz_link_tx_sva.sv
dv/formal/proofs/snz_link_tx_fv.sv
