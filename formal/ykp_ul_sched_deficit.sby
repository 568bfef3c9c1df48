[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL ykp_ul_pkg.sv ykp_ul_sched_arb.sv ykp_ul_sched_deficit.sv --top ykp_ul_sched_deficit
prep -top ykp_ul_sched_deficit

[files]
../rtl/ykp_ul_pkg.sv
../rtl/ykp_ul_sched_arb.sv
ykp_ul_sched_deficit.sv
