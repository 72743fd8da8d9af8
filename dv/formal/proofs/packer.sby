# Packer remote credits and takes, 2 ports, queues of up to 48 slots, pools
# up to 1024 slots, bounded to 6 clocks from reset by BMC (ABC bmc3)
[options]
mode bmc
depth 6

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL --top snz_packer_fv snz_pkg.sv snz_packer_table.sv snz_packer_credit.sv snz_packer_deficit.sv snz_packer_xbar.sv snz_packer.sv snz_packer_sva.sv snz_packer_fv.sv
prep -top snz_packer_fv

[files]
rtl/common/snz_pkg.sv
rtl/packer/snz_packer_table.sv
rtl/packer/snz_packer_credit.sv
rtl/packer/snz_packer_deficit.sv
rtl/packer/snz_packer_xbar.sv
rtl/packer/snz_packer.sv
dv/formal/sva/snz_packer_sva.sv
dv/formal/proofs/snz_packer_fv.sv
