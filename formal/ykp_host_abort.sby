[tasks]
prove host
cover host
queue fifo
queue_cover fifo

[options]
prove: mode prove
cover: mode cover
cover: depth 40
queue: mode prove
queue_cover: mode cover
queue_cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc bitwuzla
queue: abc pdr
queue_cover: smtbmc bitwuzla

[script]
host: read_slang -D FORMAL ykp_pkg.sv ykp_arm_if.sv ykp_fe_stat_if.sv ykp_fft_stat_if.sv ykp_slot_if.sv ykp_release_if.sv ykp_rec_if.sv ykp_rpt_ctl_if.sv ykp_sched_ctl_if.sv ykp_regs.sv ykp_desc_fetch.sv ykp_cell_ctrl.sv ykp_host_roots.sv ykp_host.sv ykp_host_abort.sv --top ykp_host_abort
host: cutpoint w:u_host.g_cell*.u_cell.pending w:u_host.g_cell*.u_cell.late_plain_q w:u_host.g_cell*.u_cell.late_marker_q w:u_host.g_cell*.u_cell.header_bad w:u_host.g_cell*.u_cell.root_bad
host: prep -top ykp_host_abort
fifo: read_slang -D FORMAL ykp_pkg.sv ykp_fft_fifo.sv ykp_fft_queue.sv ykp_host_abort_queue.sv --top ykp_host_abort_queue
fifo: cutpoint w:u_queue.cell0_older
fifo: prep -top ykp_host_abort_queue

[files]
../rtl/ykp_pkg.sv
../rtl/ykp_arm_if.sv
../rtl/ykp_fe_stat_if.sv
../rtl/ykp_fft_stat_if.sv
../rtl/ykp_slot_if.sv
../rtl/ykp_release_if.sv
../rtl/ykp_rec_if.sv
../rtl/ykp_rpt_ctl_if.sv
../rtl/ykp_sched_ctl_if.sv
../rtl/ykp_regs.sv
../rtl/ykp_desc_fetch.sv
../rtl/ykp_cell_ctrl.sv
../rtl/ykp_host_roots.sv
../rtl/ykp_host.sv
../rtl/ykp_fft_fifo.sv
../rtl/ykp_fft_queue.sv
ykp_host_abort.sv
ykp_host_abort_queue.sv
