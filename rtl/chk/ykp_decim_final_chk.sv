module ykp_decim_final_chk (
    input logic            clk,
    input logic [1:0]      in_ctx,
    input logic [1:0][4:0] group_now,
    input logic            advance,
    input logic            job_ctx,
    input logic [4:0]      job_group,
    input logic            rst_n,
    input logic [1:0]      job_pop,
    input logic [1:0]      job_empty,
    input logic [1:0]      word_write,
    input logic            take,
    input logic            active_q,
    input logic            lane_q,
    input logic [1:0]      out_valid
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

  // the oldest group of an output is still in the history when the engine reads it
  localparam int unsigned HistoryGroups = 32;
  localparam int unsigned OldestOffset = 18;

  logic [4:0] newest_q[2][2];

  always_ff @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (word_write[l]) begin
        newest_q[l][in_ctx[l]] <= group_now[l];
      end
    end
  end

  a_history_kept :
  assert property (advance |->
      int'(5'(newest_q[lane_q][job_ctx] - job_group)) < HistoryGroups - OldestOffset);

  c_both_waiting :
  cover property (job_empty == 2'b00);
  c_blocked :
  cover property (active_q && word_write[lane_q]);

endmodule

bind ykp_decim_final ykp_decim_final_chk u_chk (
    .*,
    .job_ctx  (job_q.ctx),
    .job_group(job_q.group)
);
