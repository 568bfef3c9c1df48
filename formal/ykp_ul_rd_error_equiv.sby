[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_fetch_if.sv ykp_ul_desc_if.sv ykp_ul_item_if.sv ykp_ul_ctl_if.sv ykp_ul_beat_if.sv ykp_ul_rdstat_if.sv ykp_ram_2p.sv ykp_fe_fifo.sv ykp_ul_rd_gen.sv ykp_ul_rd_buf.sv ykp_ul_rd.sv ykp_ul_rd_mutant.sv ykp_ul_host_check.sv ykp_ul_host_fetch.sv ykp_ul_rd_error_equiv.sv --top ykp_ul_rd_error_equiv
prep -top ykp_ul_rd_error_equiv

[files]
../rtl/ykp_ul_pkg.sv
../rtl/ykp_ul_fetch_if.sv
../rtl/ykp_ul_desc_if.sv
../rtl/ykp_ul_item_if.sv
../rtl/ykp_ul_ctl_if.sv
../rtl/ykp_ul_beat_if.sv
../rtl/ykp_ul_rdstat_if.sv
../rtl/ykp_ram_2p.sv
../rtl/ykp_fe_fifo.sv
../rtl/ykp_ul_rd_gen.sv
../rtl/ykp_ul_rd_buf.sv
../rtl/ykp_ul_rd.sv
../build/mutants/ul/source/M12/ykp_ul_rd_mutant.sv
../rtl/ykp_ul_host_check.sv
../rtl/ykp_ul_host_fetch.sv
ykp_ul_rd_error_equiv.sv
