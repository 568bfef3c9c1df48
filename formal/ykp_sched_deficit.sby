[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL ykp_pkg.sv ykp_sched_arb.sv ykp_sched_deficit.sv --top ykp_sched_deficit
prep -top ykp_sched_deficit

[files]
../rtl/ykp_pkg.sv
../rtl/ykp_sched_arb.sv
ykp_sched_deficit.sv
