module ykp_fe_skip_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       skip,
    input logic [1:0] busy,
    input logic [1:0] pend_q,
    input logic       pend_now_q,
    input logic       evt_pop,
    input logic       evt_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // an occasion reported at once has left before the next start marker
  a_now_room :
  assert property (skip |-> !pend_now_q);

  a_pop_valid :
  assert property (evt_pop |-> evt_valid);

  c_two_pending :
  cover property (&busy);
  c_now :
  cover property (pend_now_q);

  c_event :
  cover property ($rose(|pend_q));

endmodule

bind ykp_fe_skip ykp_fe_skip_chk u_chk (.*);
