chk/ykp_cell_ctrl_chk.sv
chk/ykp_corr_chk.sv
chk/ykp_decim_final_chk.sv
chk/ykp_det_chk.sv
chk/ykp_fe_cell_chk.sv
chk/ykp_fe_chk.sv
chk/ykp_fe_fifo_chk.sv
chk/ykp_fe_lane_chk.sv
chk/ykp_fe_skip_chk.sv
chk/ykp_fft_bf_chk.sv
chk/ykp_fft_chk.sv
chk/ykp_fft_core_chk.sv
chk/ykp_fft_fifo_chk.sv
chk/ykp_host_chk.sv
chk/ykp_rootgen_chk.sv
chk/ykp_rpt_chk.sv
chk/ykp_sched_chk.sv
chk/ykp_smem_chk.sv
chk/ykp_top_chk.sv
