[tasks]
bmc
cover
witness

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24
witness: mode bmc
witness: depth 40
witness: expect fail

[engines]
bmc: smtbmc yices
cover: smtbmc yices
witness: abc bmc3

[script]
bmc: read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_item_if.sv ykp_ul_note_if.sv ykp_ul_out_if.sv ykp_ul_est_if.sv ykp_ul_gain_if.sv ykp_ul_rdstat_if.sv ykp_ul_ctl_if.sv ykp_ul_evt_if.sv ykp_ram_2p.sv ykp_fe_fifo.sv ykp_ul_wr_out.sv ykp_ul_wr_data.sv ykp_ul_wr_cell.sv ykp_ul_wr.sv ykp_ul_wr_seq.sv --top ykp_ul_wr_seq
cover: read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_item_if.sv ykp_ul_note_if.sv ykp_ul_out_if.sv ykp_ul_est_if.sv ykp_ul_gain_if.sv ykp_ul_rdstat_if.sv ykp_ul_ctl_if.sv ykp_ul_evt_if.sv ykp_ram_2p.sv ykp_fe_fifo.sv ykp_ul_wr_out.sv ykp_ul_wr_data.sv ykp_ul_wr_cell.sv ykp_ul_wr.sv ykp_ul_wr_seq.sv --top ykp_ul_wr_seq
witness: read_slang -D FORMAL -D FAST_MEMORY -D WITNESS ykp_ul_pkg.sv ykp_ul_item_if.sv ykp_ul_note_if.sv ykp_ul_out_if.sv ykp_ul_est_if.sv ykp_ul_gain_if.sv ykp_ul_rdstat_if.sv ykp_ul_ctl_if.sv ykp_ul_evt_if.sv ykp_ram_2p.sv ykp_fe_fifo.sv ykp_ul_wr_out.sv ykp_ul_wr_data.sv ykp_ul_wr_cell.sv ykp_ul_wr.sv ykp_ul_wr_seq.sv --top ykp_ul_wr_seq
prep -top ykp_ul_wr_seq

[files]
../rtl/ykp_ul_pkg.sv
../rtl/ykp_ul_item_if.sv
../rtl/ykp_ul_note_if.sv
../rtl/ykp_ul_out_if.sv
../rtl/ykp_ul_est_if.sv
../rtl/ykp_ul_gain_if.sv
../rtl/ykp_ul_rdstat_if.sv
../rtl/ykp_ul_ctl_if.sv
../rtl/ykp_ul_evt_if.sv
../rtl/ykp_ram_2p.sv
../rtl/ykp_fe_fifo.sv
../rtl/ykp_ul_wr_out.sv
../rtl/ykp_ul_wr_data.sv
../rtl/ykp_ul_wr_cell.sv
../rtl/ykp_ul_wr.sv
ykp_ul_wr_seq.sv
