module ykp_fe_chk
  import ykp_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic        [NumLanes-1:0]                lane_tready,
    input logic        [NumCells-1:0]                arm_valid,
    input logic        [NumCells-1:0]                arm_ready,
    input logic        [NumCells-1:0]                abort,
    input half_state_e [NumCells-1:0][NumHalves-1:0] state,
    input logic                                      fe_take,
    input cell_t                                     fe_take_cell,
    input half_t                                     fe_take_half,
    input logic                                      fe_done,
    input cell_t                                     fe_done_cell,
    input half_t                                     fe_done_half,
    input logic                                      fe_free,
    input cell_t                                     fe_free_cell,
    input half_t                                     fe_free_half,
    input logic        [NumCells-1:0][ NumBanks-1:0] cap_we,
    input half_t       [NumCells-1:0]                cap_half,
    input logic        [NumCells-1:0]                job_valid,
    input logic        [NumCells-1:0]                job_ready,
    input fft_job_t    [NumCells-1:0]                job,
    input logic                                      evt_valid,
    input logic                                      evt_ready,
    input cap_evt_t                                  evt
);

  default clocking @(posedge clk);
  endclocking

  // ready low in reset and high out of it
  a_tready_reset :
  assert property (lane_tready == {NumLanes{rst_n}});

  default disable iff (!rst_n);

  // half requests only from the state the front end owns
  a_take_state :
  assert property (fe_take |-> state[fe_take_cell][fe_take_half] inside {HalfFree, HalfCorrelate});
  a_done_state :
  assert property (fe_done |-> state[fe_done_cell][fe_done_half] == HalfCapture);
  a_free_state :
  assert property (fe_free |-> state[fe_free_cell][fe_free_half] == HalfCapture);
  a_half_single :
  assert property ($onehot0({fe_take, fe_done, fe_free}));

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // arm handshake
    a_arm_abort :
    assert property (abort[c] |-> !arm_valid[c]);
    a_arm_held :
    assert property (arm_valid[c] && !arm_ready[c] |=> arm_valid[c] || abort[c]);

    // capture writes go to a half in capture, one bank per cycle
    a_write_state :
    assert property (|cap_we[c] |-> state[c][cap_half[c]] == HalfCapture);
    a_write_one_bank :
    assert property ($onehot0(cap_we[c]));

    // transform job handshake
    a_job_held :
    assert property (job_valid[c] && !job_ready[c] |=> job_valid[c] && $stable(job[c]));
    a_job_cell :
    assert property (job_valid[c] |-> job[c].cell_id == cell_t'(c));
    a_job_peak :
    assert property (job_valid[c] |-> !job[c].peak[0][SampleW-1] && !job[c].peak[1][SampleW-1]
        && !job[c].peak[2][SampleW-1] && !job[c].peak[3][SampleW-1]);

    c_job_stall :
    cover property (job_valid[c] && !job_ready[c]);
    c_reclaim :
    cover property (evt_valid && evt.cell_id == cell_t'(c) && evt.kind == CapReclaim);
  end

  // event handshake
  a_evt_held :
  assert property (evt_valid && !evt_ready |=> evt_valid && $stable(evt));
  a_evt_kind :
  assert property (evt_valid |-> evt.kind inside {CapDone, CapIncomplete, CapOverrun, CapReclaim,
                                                  CapAborted});

endmodule

bind ykp_fe ykp_fe_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_tready(lane_tready),
    .arm_valid(arm.arm_valid),
    .arm_ready(arm.arm_ready),
    .abort(arm.cell_abort),
    .state(half.state),
    .fe_take(half.fe_take),
    .fe_take_cell(half.fe_take_cell),
    .fe_take_half(half.fe_take_half),
    .fe_done(half.fe_done),
    .fe_done_cell(half.fe_done_cell),
    .fe_done_half(half.fe_done_half),
    .fe_free(half.fe_free),
    .fe_free_cell(half.fe_free_cell),
    .fe_free_half(half.fe_free_half),
    .cap_we(cap_wr.we),
    .cap_half(cap_wr.half),
    .job_valid(fft_job.valid),
    .job_ready(fft_job.ready),
    .job(fft_job.job),
    .evt_valid(cap_evt.valid),
    .evt_ready(cap_evt.ready),
    .evt(cap_evt.evt)
);
