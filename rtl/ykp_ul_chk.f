chk/ykp_ul_host_chk.sv
chk/ykp_ul_sched_chk.sv
chk/ykp_ul_mmse_chk.sv
chk/ykp_ul_eq_chk.sv
chk/ykp_ul_ref_chk.sv
chk/ykp_ul_chest_chk.sv
chk/ykp_ul_rd_chk.sv
chk/ykp_ul_wr_chk.sv
chk/ykp_ul_wr_cell_chk.sv
