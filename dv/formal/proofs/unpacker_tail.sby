# Stream buffer tail and pool bound, 512-slot pool, 2 CXS slots, 8-bit slot
# data, RAM rows left free, bounded to 13 clocks from reset by BMC (ABC bmc3)
[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
!sed -e 's/\(SLOT_W *= *\)128;/\18;/' snz_pkg.sv > snz_pkg_narrow.sv
read_slang -D SYNTHESIS -D FORMAL -D SNZ_FV_TAIL_ONLY -G POOL_SLOTS=512 --top snz_unpacker_stream_fv snz_pkg_narrow.sv snz_ram_1p.sv snz_fv_fakeram.sv snz_unpacker_stream.sv snz_unpacker_stream_sva.sv snz_unpacker_stream_fv.sv
prep -top snz_unpacker_stream_fv
setundef -undriven -anyseq

[files]
rtl/common/snz_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/unpacker/snz_unpacker_stream.sv
dv/formal/proofs/snz_fv_fakeram.sv
dv/formal/sva/snz_unpacker_stream_sva.sv
dv/formal/proofs/snz_unpacker_stream_fv.sv
