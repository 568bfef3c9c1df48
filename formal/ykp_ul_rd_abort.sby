[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_fetch_if.sv ykp_ul_item_if.sv ykp_ul_ctl_if.sv ykp_ul_beat_if.sv ykp_ul_rdstat_if.sv ykp_ram_2p.sv ykp_fe_fifo.sv ykp_ul_rd_gen.sv ykp_ul_rd_buf.sv ykp_ul_rd.sv ykp_ul_rd_abort.sv --top ykp_ul_rd_abort
prep -top ykp_ul_rd_abort

[files]
../rtl/ykp_ul_pkg.sv
../rtl/ykp_ul_fetch_if.sv
../rtl/ykp_ul_item_if.sv
../rtl/ykp_ul_ctl_if.sv
../rtl/ykp_ul_beat_if.sv
../rtl/ykp_ul_rdstat_if.sv
../rtl/ykp_ram_2p.sv
../rtl/ykp_fe_fifo.sv
../rtl/ykp_ul_rd_gen.sv
../rtl/ykp_ul_rd_buf.sv
../rtl/ykp_ul_rd.sv
ykp_ul_rd_abort.sv
