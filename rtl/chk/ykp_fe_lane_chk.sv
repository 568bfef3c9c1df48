module ykp_fe_lane_chk (
    input logic clk,
    input logic rst_n,
    input logic kept_valid_q,
    input logic push,
    input logic wr_pop,
    input logic wr_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the energy multiplier takes two cycles per kept sample
  a_kept_spacing :
  assert property (kept_valid_q |=> !kept_valid_q);

  // write queue handshake
  a_pop_valid :
  assert property (wr_pop |-> wr_valid);
  c_push :
  cover property (push);

endmodule

bind ykp_fe_lane ykp_fe_lane_chk u_chk (.*);
