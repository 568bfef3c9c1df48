[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL ykp_pkg.sv ykp_half_if.sv ykp_cap_wr_if.sv ykp_smem_port_if.sv ykp_ram_1p.sv ykp_smem.sv ykp_smem_halves.sv --top ykp_smem_halves
cutpoint w:*u_ram.rdata
prep -top ykp_smem_halves

[files]
../rtl/ykp_pkg.sv
../rtl/ykp_half_if.sv
../rtl/ykp_cap_wr_if.sv
../rtl/ykp_smem_port_if.sv
../rtl/ykp_ram_1p.sv
../rtl/ykp_smem.sv
ykp_smem_halves.sv
