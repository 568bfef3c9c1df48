ykp_pkg.sv
ykp_det_pkg.sv
ykp_fe_coef_pkg.sv
ykp_arm_if.sv
ykp_cap_evt_if.sv
ykp_cap_wr_if.sv
ykp_fe_stat_if.sv
ykp_fft_done_if.sv
ykp_fft_stat_if.sv
ykp_fft_job_if.sv
ykp_half_if.sv
ykp_item_if.sv
ykp_pdp_done_if.sv
ykp_pdp_rd_if.sv
ykp_rec_if.sv
ykp_release_if.sv
ykp_root_if.sv
ykp_rpt_ctl_if.sv
ykp_sched_ctl_if.sv
ykp_slot_if.sv
ykp_smem_port_if.sv
ykp_cell_ctrl.sv
ykp_corr.sv
ykp_corr_issue.sv
ykp_corr_mult.sv
ykp_corr_power.sv
ykp_corr_queue.sv
ykp_decim.sv
ykp_decim_final.sv
ykp_decim_hb.sv
ykp_decim_taps.sv
ykp_desc_fetch.sv
ykp_det.sv
ykp_det_eval.sv
ykp_det_interp.sv
ykp_det_lane.sv
ykp_det_mult.sv
ykp_det_readout.sv
ykp_det_setup.sv
ykp_det_sidelobe_rom.sv
ykp_fe.sv
ykp_fe_cell.sv
ykp_fe_fifo.sv
ykp_fe_lane.sv
ykp_fe_mult.sv
ykp_fe_skip.sv
ykp_fe_streams.sv
ykp_fft.sv
ykp_fft_bf.sv
ykp_fft_core.sv
ykp_fft_delay.sv
ykp_fft_fifo.sv
ykp_fft_queue.sv
ykp_fft_rom.sv
ykp_fft_twiddle.sv
ykp_host.sv
ykp_host_roots.sv
ykp_ifft2.sv
ykp_ifft2_path.sv
ykp_ifft2_rom.sv
ykp_ifft2_sdf.sv
ykp_ifft2_twiddle.sv
ykp_nco.sv
ykp_pdp.sv
ykp_ram_1p.sv
ykp_ram_2p.sv
ykp_ram_dp.sv
ykp_regs.sv
ykp_rootgen.sv
ykp_rootgen_lane.sv
ykp_rootgen_prep.sv
ykp_rootgen_sine.sv
ykp_rpt.sv
ykp_rpt_cell.sv
ykp_sched.sv
ykp_sched_arb.sv
ykp_sched_gen.sv
ykp_sched_occ.sv
ykp_smem.sv
ykp_top.sv
