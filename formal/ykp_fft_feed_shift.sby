[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL ykp_pkg.sv ykp_fft_job_if.sv ykp_fft_done_if.sv ykp_fft_stat_if.sv ykp_half_if.sv ykp_smem_port_if.sv ykp_fft_fifo.sv ykp_fft_queue.sv ykp_ram_1p.sv ykp_ram_2p.sv ykp_ram_dp.sv ykp_fft_rom.sv ykp_fft_twiddle.sv ykp_fft_bf.sv ykp_fft_delay.sv ykp_fft_core.sv ykp_fft.sv ykp_fft_feed_shift.sv --top ykp_fft_feed_shift
cutpoint w:u_fft.u_core.long_idle w:u_fft.u_core.out_valid w:u_fft.u_core.out_first w:u_fft.u_core.out_bin w:u_fft.u_core.out_data w:u_fft.u_core.out_exponent w:u_fft.u_core.out_saturated
prep -top ykp_fft_feed_shift

[files]
../rtl/ykp_pkg.sv
../rtl/ykp_fft_job_if.sv
../rtl/ykp_fft_done_if.sv
../rtl/ykp_fft_stat_if.sv
../rtl/ykp_half_if.sv
../rtl/ykp_smem_port_if.sv
../rtl/ykp_fft_fifo.sv
../rtl/ykp_fft_queue.sv
../rtl/ykp_ram_1p.sv
../rtl/ykp_ram_2p.sv
../rtl/ykp_ram_dp.sv
../rtl/ykp_fft_rom.sv
../rtl/ykp_fft_twiddle.sv
../rtl/ykp_fft_bf.sv
../rtl/ykp_fft_delay.sv
../rtl/ykp_fft_core.sv
../rtl/ykp_fft.sv
ykp_fft_feed_shift.sv
