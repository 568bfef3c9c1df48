[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 50

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_item_if.sv ykp_ul_ref_if.sv ykp_ul_ctl_if.sv ykp_fe_fifo.sv ykp_fe_mult.sv ykp_ul_item_queue.sv ykp_ul_ref_sine.sv ykp_ul_ref.sv ykp_ul_ref_mutant.sv ykp_ul_ref_recip_equiv.sv --top ykp_ul_ref_recip_equiv
prep -top ykp_ul_ref_recip_equiv
# the fifo and the sine tables as plain logic, which the solvers handle far faster than arrays
memory_map
opt -fast
# the search assumes what the proof task proves, so that it never compares the multipliers bit by bit
cover: chformal -assert -assert2assume

[files]
../rtl/ykp_ul_pkg.sv
../rtl/ykp_ul_item_if.sv
../rtl/ykp_ul_ref_if.sv
../rtl/ykp_ul_ctl_if.sv
../rtl/ykp_fe_fifo.sv
../rtl/ykp_fe_mult.sv
../rtl/ykp_ul_item_queue.sv
../rtl/ykp_ul_ref_sine.sv
../rtl/ykp_ul_ref.sv
../build/mutants/ul/source/M17/ykp_ul_ref_mutant.sv
ykp_ul_ref_recip_equiv.sv
