# Stream buffer order, 32-slot pool, 2 CXS slots, 8-bit slot data, bounded
# to 9 clocks from reset by BMC (ABC bmc3)
[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
!sed -e 's/\(SLOT_W *= *\)128;/\18;/' snz_pkg.sv > snz_pkg_narrow.sv
read_slang -D SYNTHESIS -D FORMAL -Wno-range-oob --top snz_unpacker_stream_fv snz_pkg_narrow.sv snz_ram_1p.sv snz_unpacker_stream.sv snz_unpacker_stream_sva.sv snz_unpacker_stream_fv.sv
prep -top snz_unpacker_stream_fv

[files]
rtl/common/snz_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/unpacker/snz_unpacker_stream.sv
dv/formal/sva/snz_unpacker_stream_sva.sv
dv/formal/proofs/snz_unpacker_stream_fv.sv
