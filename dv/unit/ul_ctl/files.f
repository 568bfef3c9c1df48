../../../rtl/ykp_ul_pkg.sv
../../../rtl/ykp_ul_fetch_if.sv
../../../rtl/ykp_ul_desc_if.sv
../../../rtl/ykp_ul_alloc_if.sv
../../../rtl/ykp_ul_item_if.sv
../../../rtl/ykp_ul_note_if.sv
../../../rtl/ykp_ul_ctl_if.sv
../../../rtl/ykp_ul_evt_if.sv
../../../rtl/ykp_ram_2p.sv
../../../rtl/ykp_ul_host_check.sv
../../../rtl/ykp_ul_host_fetch.sv
../../../rtl/ykp_ul_host_regs.sv
../../../rtl/ykp_ul_host.sv
../../../rtl/ykp_ul_sched_arb.sv
../../../rtl/ykp_ul_sched_cell.sv
../../../rtl/ykp_ul_sched.sv
../../../rtl/chk/ykp_ul_host_chk.sv
../../../rtl/chk/ykp_ul_sched_chk.sv
ykp_ul_ctl_tb.sv
