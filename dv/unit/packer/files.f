rtl/common/snz_pkg.sv
rtl/packer/snz_packer_table.sv
rtl/packer/snz_packer_credit.sv
rtl/packer/snz_packer_deficit.sv
rtl/packer/snz_packer_xbar.sv
rtl/packer/snz_packer.sv
dv/unit/packer/tb_packer_pkg.sv
dv/unit/packer/tb_packer.sv
dv/formal/sva/snz_packer_sva.sv
