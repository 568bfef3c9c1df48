../../tb/ykp_tb_pkg.sv
../../tb/ykp_tb_axi_mem.sv
../../tb/ykp_tb_axi_chk.sv
../../tb/ykp_tb_apb_host.sv
../../tb/ykp_tb_watchdog.sv
ykp_ul_tb.sv
ykp_ul_tb_cover.sv
