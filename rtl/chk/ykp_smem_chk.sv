module ykp_smem_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input half_state_e [NumCells-1:0][NumHalves-1:0] state,
    input logic fe_take,
    input cell_t fe_take_cell,
    input half_t fe_take_half,
    input logic fe_done,
    input cell_t fe_done_cell,
    input half_t fe_done_half,
    input logic fe_free,
    input cell_t fe_free_cell,
    input half_t fe_free_half,
    input logic fft_done,
    input cell_t fft_done_cell,
    input half_t fft_done_half,
    input logic sched_free,
    input cell_t sched_free_cell,
    input half_t sched_free_half,
    input logic [NumBanks-1:0] fft_en,
    input cell_t [NumBanks-1:0] fft_cell,
    input half_t [NumBanks-1:0] fft_half,
    input logic corr_en,
    input logic corr_we
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // requests fit the state of their half
  a_take_state :
  assert property (fe_take |-> state[fe_take_cell][fe_take_half] inside {HalfFree, HalfCorrelate});
  a_done_state :
  assert property (fe_done |-> state[fe_done_cell][fe_done_half] == HalfCapture);
  a_free_state :
  assert property (fe_free |-> state[fe_free_cell][fe_free_half] == HalfCapture);
  a_fft_state :
  assert property (fft_done |-> state[fft_done_cell][fft_done_half] == HalfTransform);
  a_sched_state :
  assert property (sched_free |-> state[sched_free_cell][sched_free_half] == HalfCorrelate);

  // one front-end request per cycle
  a_fe_single :
  assert property ($onehot0({fe_take, fe_done, fe_free}));

  // the transform touches only halves it owns
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_fft_owner :
    assert property (fft_en[b] |-> state[fft_cell[b]][fft_half[b]] == HalfTransform);
  end

  a_corr_read_only :
  assert property (corr_en |-> !corr_we);

  // every half is free after reset
  a_reset_free :
  assert property (disable iff (1'b0) $rose(
      rst_n
  ) |-> state == {(NumCells * NumHalves) {HalfFree}});

  c_reclaim :
  cover property (fe_take && state[fe_take_cell][fe_take_half] == HalfCorrelate);
  c_take_release :
  cover property (fe_take && sched_free && fe_take_cell == sched_free_cell
      && fe_take_half == sched_free_half);

endmodule

bind ykp_smem ykp_smem_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .fe_take(half.fe_take),
    .fe_take_cell(half.fe_take_cell),
    .fe_take_half(half.fe_take_half),
    .fe_done(half.fe_done),
    .fe_done_cell(half.fe_done_cell),
    .fe_done_half(half.fe_done_half),
    .fe_free(half.fe_free),
    .fe_free_cell(half.fe_free_cell),
    .fe_free_half(half.fe_free_half),
    .fft_done(half.fft_done),
    .fft_done_cell(half.fft_done_cell),
    .fft_done_half(half.fft_done_half),
    .sched_free(half.sched_free),
    .sched_free_cell(half.sched_free_cell),
    .sched_free_half(half.sched_free_half),
    .fft_en(fft_en),
    .fft_cell(fft_cell),
    .fft_half(fft_half),
    .corr_en(corr_port.en),
    .corr_we(corr_port.we)
);
