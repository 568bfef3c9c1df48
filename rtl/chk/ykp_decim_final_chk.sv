module ykp_decim_final_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] job_pop,
    input logic [1:0] job_empty,
    input logic [1:0] word_write,
    input logic       take,
    input logic       active_q,
    input logic       lane_q,
    input logic [1:0] out_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // one job at a time, from a queue that holds one
  a_pop_one :
  assert property ($onehot0(job_pop));
  a_pop_filled :
  assert property ((job_pop & job_empty) == '0);
  a_take_free :
  assert property (take |-> !active_q || !word_write[lane_q]);

  // outputs go to one lane per cycle
  a_out_one :
  assert property ($onehot0(out_valid));

  c_both_waiting :
  cover property (job_empty == 2'b00);
  c_blocked :
  cover property (active_q && word_write[lane_q]);

endmodule

bind ykp_decim_final ykp_decim_final_chk u_chk (.*);
