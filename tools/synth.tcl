# Synthesis and timing estimate of the block or of one unit at the slow corner.
# gatesyn tools/synth.tcl TOP FILE_LIST CONSTRAINTS OUT_DIR LIBERTY...
lassign $argv top file_list constraints out_dir
set libraries [lrange $argv 4 end]

foreach library $libraries {
  read_liberty $library
}
read_lef $::env(IHP_TECH_LEF)
set_design_rules -same_polarity

set list_dir [file dirname $file_list]
set sources {}
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} { continue }
  lappend sources [file join $list_dir $line]
}
read_rtl -top $top -define YKP_SRAM_MACROS {*}$sources
read_sdc $constraints
set_thread_count $::env(SYNTH_THREADS)
# a block whose units miss the period by their wires alone aims at a share of it
if {[info exists ::env(SYNTH_AIM)]} {
  set_layout_estimate -figures [list aim $::env(SYNTH_AIM)]
}
# inner stages guide the equivalence check of the unit's netlists
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -group_count 400 -format end > $out_dir/endpoints.txt
report_checks -path_count 1 > $out_dir/worst_path.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/$top.v
