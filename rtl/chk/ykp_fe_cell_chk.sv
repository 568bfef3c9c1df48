module ykp_fe_cell_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       take_reclaims,
    input logic       reclaim_pend_q,
    input logic       capture_complete,
    input logic       done_evt_q,
    input logic       close_late,
    input logic       close_superseded,
    input logic       close_abort,
    input logic       incomplete_evt_q,
    input logic       start_overrun,
    input logic       overrun_evt_q,
    input logic       abort_cap_evt_q,
    input logic       abort_arm_evt_q,
    input logic       cell_abort,
    input logic       armed_q,
    input logic       cap_active_q,
    input logic [3:0] done_pend_q,
    input logic [3:0] done_set,
    input logic [3:0] free_pend_q,
    input logic [3:0] free_set,
    input logic       evt_valid,
    input logic       evt_pop
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a pending event is never overwritten before it is sent
  a_reclaim_kept :
  assert property (take_reclaims |-> !reclaim_pend_q);
  a_done_kept :
  assert property (capture_complete |-> !done_evt_q);
  a_incomplete_kept :
  assert property ((close_late || close_superseded) && !close_abort |-> !incomplete_evt_q);
  a_overrun_kept :
  assert property (start_overrun |-> !overrun_evt_q);
  a_abort_cap_kept :
  assert property (close_abort |-> !abort_cap_evt_q);
  a_abort_arm_kept :
  assert property (cell_abort && armed_q |-> !abort_arm_evt_q);

  // a half is never asked to change twice
  a_done_once :
  assert property ((done_set & done_pend_q) == '0);
  a_free_once :
  assert property ((free_set & free_pend_q) == '0);

  a_pop_valid :
  assert property (evt_pop |-> evt_valid);

  // an abort leaves nothing armed or capturing
  a_abort_clears :
  assert property (cell_abort ##1 cell_abort |-> !armed_q && !cap_active_q);

endmodule

bind ykp_fe_cell ykp_fe_cell_chk u_chk (.*);
