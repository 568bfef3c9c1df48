# 80 MHz single clock
create_clock -name clk -period 12.5 [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]

# The same file constrains the whole block and each unit laid out alone. Ports of the block, and the
# lanes, APB and AXI ports of the units, keep these budgets.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 5.0 $data_inputs
set_input_delay -clock clk -min 0.5 $data_inputs
set_output_delay -clock clk -max 5.0 [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]

# Unit ports that belong to a link between two units are named link.member (arm.arm_valid). The
# members below pass logic in both units, as listed in the unit boundary table of the datapath
# specification.
set joint_members {
  ykp_host {arm.arm_valid arm.arm_ready arm.marker rec.host_valid rec.host_ready rpt.ring_log2
    rpt.wr_pending sched.owed}
  ykp_fe {arm.arm_valid arm.arm_ready arm.marker cap_evt.ready fft_job.job fft_job.valid fft_job.ready
    half.fe_*}
  ykp_smem {half.fe_* fft_port0.rdata fft_port1.rdata}
  ykp_fft {job.job job.valid job.ready done.valid done.ready port0.rdata port1.rdata}
  ykp_sched {cap_evt.ready fft_done.valid fft_done.ready half.fe_take* ctl.owed item.valid
    item.ready}
  ykp_corr {item.valid item.ready done.done done.valid done.ready pdp_rd.rdata pdp_rd.en root.prep_ready}
  ykp_det {done.done done.valid done.ready pdp_rd.rdata pdp_rd.en}
  ykp_rpt {rec.host_valid rec.host_ready ctl.ring_log2 ctl.wr_pending}
  ykp_rootgen {root.prep_ready}
}

# current_design gives the name in some timers and a design object in others
set sdc_design [current_design]
if {![string match ykp_* $sdc_design]} {
  set sdc_design [get_full_name $sdc_design]
}
set sdc_unit [dict exists $joint_members $sdc_design]

if {$sdc_unit} {
  # link hold
  # The sender holds its link outputs until 0.5 ns after the edge at its clock port, and the
  # receiver takes a link input as changing no earlier, so the two unit layouts together cover
  # hold across the link as long as the clock reaches the two units within the wire delay of the
  # link, which the assembled block's clock tree must meet.
  set_input_delay -clock clk -min 0.5 [get_ports -filter {direction == input} *.*]
  set_output_delay -clock clk -min -0.5 [get_ports -filter {direction == output} *.*]

  # link setup
  # A member that leaves a register, or enters registers only, keeps 5.0 ns at both ends, which
  # leaves 7.2 ns to the logic on the other side. A member with logic on both sides gets 6.5 ns at
  # both ends, so each side has 5.7 ns and 0.8 ns is left for the route between the units.
  set joint_ports [dict get $joint_members $sdc_design]
  set joint_inputs [get_ports -quiet -filter {direction == input} $joint_ports]
  if {[llength $joint_inputs]} {
    set_input_delay -clock clk -max 6.5 $joint_inputs
  }
  set_output_delay -clock clk -max 6.5 [get_ports -filter {direction == output} $joint_ports]
}

# reset
# rst_n leaves the SoC's reset synchronizer at 2.0 ns. A unit sees it after the block's reset tree,
# budgeted at 1.5 ns more, because rst_n also gates handshakes that cross to other units.
set_input_delay -clock clk -max [expr {$sdc_unit ? 3.5 : 2.0}] [get_ports rst_n]
set_input_delay -clock clk -min 0.5 [get_ports rst_n]
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [get_ports rst_n]
