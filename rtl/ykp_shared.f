ykp_pkg.sv
ykp_arm_if.sv
ykp_cap_evt_if.sv
ykp_cap_wr_if.sv
ykp_fe_stat_if.sv
ykp_fft_done_if.sv
ykp_fft_job_if.sv
ykp_half_if.sv
ykp_item_if.sv
ykp_pdp_done_if.sv
ykp_pdp_rd_if.sv
ykp_ram_1p.sv
ykp_ram_2p.sv
ykp_rec_if.sv
ykp_release_if.sv
ykp_root_if.sv
ykp_rpt_ctl_if.sv
ykp_sched_ctl_if.sv
ykp_slot_if.sv
ykp_smem_port_if.sv
