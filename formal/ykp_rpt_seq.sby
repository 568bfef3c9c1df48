[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 23
cover: mode cover
cover: depth 32

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL ykp_pkg.sv ykp_rec_if.sv ykp_rpt_ctl_if.sv ykp_ram_2p.sv ykp_rpt_cell.sv ykp_rpt.sv ykp_rpt_seq.sv --top ykp_rpt_seq
prep -top ykp_rpt_seq

[files]
../rtl/ykp_pkg.sv
../rtl/ykp_rec_if.sv
../rtl/ykp_rpt_ctl_if.sv
../rtl/ykp_ram_2p.sv
../rtl/ykp_rpt_cell.sv
../rtl/ykp_rpt.sv
ykp_rpt_seq.sv
