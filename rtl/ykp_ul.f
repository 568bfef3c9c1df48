ykp_ul_pkg.sv
ykp_ul_chest_tables_pkg.sv
ykp_ul_fetch_if.sv
ykp_ul_desc_if.sv
ykp_ul_alloc_if.sv
ykp_ul_item_if.sv
ykp_ul_note_if.sv
ykp_ul_ctl_if.sv
ykp_ul_evt_if.sv
ykp_ul_beat_if.sv
ykp_ul_rdstat_if.sv
ykp_ul_ref_if.sv
ykp_ul_chan_if.sv
ykp_ul_weight_if.sv
ykp_ul_slope_if.sv
ykp_ul_est_if.sv
ykp_ul_gain_if.sv
ykp_ul_out_if.sv
ykp_ram_1p.sv
ykp_ram_2p.sv
ykp_ram_dp.sv
ykp_fe_fifo.sv
ykp_fe_mult.sv
ykp_ul_host_check.sv
ykp_ul_host_fetch.sv
ykp_ul_host_regs.sv
ykp_ul_host.sv
ykp_ul_sched_arb.sv
ykp_ul_sched_cell.sv
ykp_ul_sched.sv
ykp_ul_rd_gen.sv
ykp_ul_rd_buf.sv
ykp_ul_rd.sv
ykp_ul_wr_out.sv
ykp_ul_wr_data.sv
ykp_ul_wr_cell.sv
ykp_ul_wr.sv
ykp_ul_eq_sine.sv
ykp_ul_eq_layer.sv
ykp_ul_eq_out.sv
ykp_ul_eq.sv
ykp_ul_mmse_seed.sv
ykp_ul_mmse_core.sv
ykp_ul_mmse.sv
ykp_ul_item_queue.sv
ykp_ul_ref_sine.sv
ykp_ul_ref.sv
ykp_ul_chest_front.sv
ykp_ul_chest_rotate.sv
ykp_ul_chest_smooth.sv
ykp_ul_chest_cordic.sv
ykp_ul_chest_div.sv
ykp_ul_chest_stats.sv
ykp_ul_chest_chan.sv
ykp_ul_chest.sv
ykp_ul_top.sv
