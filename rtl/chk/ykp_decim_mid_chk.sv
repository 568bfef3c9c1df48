module ykp_decim_mid_chk (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic busy_q,
    input logic last_step,
    input logic two_pop,
    input logic three_pop,
    input logic two_empty,
    input logic three_empty,
    input logic mid_valid,
    input logic out_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one output at a time, stage 3 first
  a_pop_one :
  assert property (!(two_pop && three_pop));
  a_pop_filled :
  assert property (!(two_pop && two_empty) && !(three_pop && three_empty));
  a_three_first :
  assert property (two_pop |-> three_empty);
  a_take_free :
  assert property (take |-> !busy_q || last_step);

  // a result goes to stage 3 or out, never both
  a_result_one :
  assert property (!(mid_valid && out_valid));

  c_both_waiting :
  cover property (!two_empty && !three_empty);

endmodule

bind ykp_decim_mid ykp_decim_mid_chk u_chk (.*);
