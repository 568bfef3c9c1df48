../tb/ykp_tb_pkg.sv
../tb/ykp_tb_radio.sv
../tb/ykp_tb_axi_mem.sv
../tb/ykp_tb_axi_chk.sv
../tb/ykp_tb_rec_mon.sv
../tb/ykp_tb_apb_host.sv
../tb/ykp_tb_watchdog.sv
../tb/ykp_tb_errors.sv
ykp_gate_perf_mon.sv
ykp_tb_overrun.sv
../tb/tb.sv
