ykp_tb_pkg.sv
ykp_tb_radio.sv
ykp_tb_axi_mem.sv
ykp_tb_axi_chk.sv
ykp_tb_rec_mon.sv
ykp_tb_apb_host.sv
ykp_tb_watchdog.sv
ykp_tb_perf_mon.sv
ykp_tb_errors.sv
ykp_tb_overrun.sv
ykp_tb_cover.sv
tb.sv
