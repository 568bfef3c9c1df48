chk/ykp_ul_host_chk.sv
chk/ykp_ul_sched_chk.sv
chk/ykp_ul_mmse_chk.sv
chk/ykp_ul_eq_chk.sv
