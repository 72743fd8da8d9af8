rtl/common/snz_pkg.sv
rtl/common/snz_ram_1p.sv
rtl/unpacker/snz_unpacker_stream.sv
rtl/unpacker/snz_unpacker.sv
dv/unit/unpacker/unp_if.sv
dv/unit/unpacker/unp_tb_pkg.sv
dv/unit/unpacker/tb_unpacker.sv
dv/formal/sva/snz_unpacker_stream_sva.sv
