chk/ykp_ul_rd_chk.sv
chk/ykp_ul_wr_chk.sv
chk/ykp_ul_wr_cell_chk.sv
