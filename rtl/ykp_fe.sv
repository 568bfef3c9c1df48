module ykp_fe
  import ykp_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic             [NumLanes-1:0]             lane_tvalid,
    output logic             [NumLanes-1:0]             lane_tready,
    input  logic             [NumLanes-1:0][ CplxW-1:0] lane_tdata,
    input  logic             [NumLanes-1:0][TuserW-1:0] lane_tuser,
           ykp_arm_if.fe                                arm,
           ykp_fe_stat_if.fe                            stat,
           ykp_half_if.fe                               half,
           ykp_cap_wr_if.fe                             cap_wr,
           ykp_fft_job_if.fe                            fft_job,
           ykp_cap_evt_if.fe                            cap_evt
);

  localparam int unsigned PeakW = SampleW - 1;

  // the radio cannot be stalled
  assign lane_tready = {NumLanes{rst_n}};

  // lanes
  logic [NumLanes-1:0] beat_valid;
  logic [NumLanes-1:0] beat_ctx;
  logic [NumLanes-1:0] beat_marker;
  logic [NumLanes-1:0] feed;
  logic [NumLanes-1:0] feed_first;
  logic [NumLanes-1:0][PhaseW-1:0] feed_freq;
  logic [NumLanes-1:0] feed_short;
  logic [NumLanes-1:0][1:0] keep;
  logic [NumCells-1:0] flush;
  logic [NumCells-1:0] cap_short;
  logic [NumCells-1:0] cap_two_reps;
  logic [NumLanes-1:0] wr_valid;
  logic [NumLanes-1:0] wr_rep;
  logic [NumLanes-1:0] wr_bank;
  logic [NumLanes-1:0][BankAddrW-1:0] wr_addr;
  logic [NumLanes-1:0][WordW-1:0] wr_data;
  logic [NumLanes-1:0] wr_last;
  logic [NumLanes-1:0][PeakW-1:0] wr_peak;
  logic [NumLanes-1:0][EnergyLenW-1:0] wr_energy_len;
  logic [NumLanes-1:0] wr_pop;
  logic [NumLanes-1:0] mix_valid;
  logic [NumLanes-1:0] mix_ctx;
  logic [NumLanes-1:0] mix_first;
  logic [NumLanes-1:0] mix_short;
  cplx_t [NumLanes-1:0] mix_data;
  logic [NumLanes-1:0] dec_valid;
  logic [NumCells-1:0] dec_ctx;
  logic [NumCells-1:0] dec_first;
  cplx_t [NumCells-1:0] dec_data;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    ykp_fe_lane #(
        .Lane(l)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .tvalid       (lane_tvalid[l]),
        .tdata        (lane_tdata[l]),
        .tuser        (lane_tuser[l]),
        .lane_error   (stat.lane_error[l]),
        .beat_valid   (beat_valid[l]),
        .beat_ctx     (beat_ctx[l]),
        .beat_marker  (beat_marker[l]),
        .feed         (feed[l]),
        .feed_first   (feed_first[l]),
        .feed_freq    (feed_freq[l]),
        .feed_short   (feed_short[l]),
        .keep         (keep[l]),
        .flush        (flush[l/2]),
        .cap_short    (cap_short[l/2]),
        .cap_two_reps (cap_two_reps[l/2]),
        .mix_valid    (mix_valid[l]),
        .mix_ctx      (mix_ctx[l]),
        .mix_first    (mix_first[l]),
        .mix_short    (mix_short[l]),
        .mix_data     (mix_data[l]),
        .dec_valid    (dec_valid[l]),
        .dec_ctx      (dec_ctx[l/2]),
        .dec_first    (dec_first[l/2]),
        .dec_data     (dec_data[l/2]),
        .wr_valid     (wr_valid[l]),
        .wr_rep       (wr_rep[l]),
        .wr_bank      (wr_bank[l]),
        .wr_addr      (wr_addr[l]),
        .wr_data      (wr_data[l]),
        .wr_last      (wr_last[l]),
        .wr_peak      (wr_peak[l]),
        .wr_energy_len(wr_energy_len[l]),
        .wr_pop       (wr_pop[l])
    );
  end

  // decimators, one per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_decim
    ykp_decim u_decim (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mix_valid[2*c+:2]),
        .in_ctx   (mix_ctx[2*c+:2]),
        .in_first (mix_first[2*c+:2]),
        .in_short (mix_short[2*c+:2]),
        .in_data  (mix_data[2*c+:2]),
        .out_valid(dec_valid[2*c+:2]),
        .out_ctx  (dec_ctx[c]),
        .out_first(dec_first[c]),
        .out_data (dec_data[c])
    );
  end

  // cells
  logic [NumCells-1:0] take_req;
  half_t [NumCells-1:0] take_half;
  logic [NumCells-1:0] take_grant;
  logic [NumCells-1:0] done_req;
  half_t [NumCells-1:0] done_half;
  logic [NumCells-1:0] done_grant;
  logic [NumCells-1:0] free_req;
  half_t [NumCells-1:0] free_half;
  logic [NumCells-1:0] free_grant;
  logic [NumCells-1:0] evt_valid;
  cap_evt_t [NumCells-1:0] evt;
  logic [NumCells-1:0] evt_pop;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // an occasion that is late by this cycle's marker is not taken
    logic arm_offer;
    assign arm_offer = arm.arm_valid[c]
        && !(arm.marker[c] ? arm.late_marker[c] : arm.late_plain[c]);

    ykp_fe_cell #(
        .Cell(c)
    ) u_cell (
        .clk          (clk),
        .rst_n        (rst_n),
        .arm_valid    (arm_offer),
        .arm_ready    (arm.arm_ready[c]),
        .arm_slot     (arm.arm_slot[c]),
        .arm_cfg      (arm.arm_cfg[c]),
        .cell_abort   (arm.cell_abort[c]),
        .marker       (arm.marker[c]),
        .subframe     (arm.subframe[c]),
        .beat_valid   (beat_valid[2*c+:2]),
        .beat_ctx     (beat_ctx[2*c+:2]),
        .beat_marker  (beat_marker[2*c+:2]),
        .feed         (feed[2*c+:2]),
        .feed_first   (feed_first[2*c+:2]),
        .feed_freq    (feed_freq[2*c+:2]),
        .feed_short   (feed_short[2*c+:2]),
        .keep         (keep[2*c+:2]),
        .flush        (flush[c]),
        .cap_short    (cap_short[c]),
        .cap_two_reps (cap_two_reps[c]),
        .wr_valid     (wr_valid[2*c+:2]),
        .wr_rep       (wr_rep[2*c+:2]),
        .wr_bank      (wr_bank[2*c+:2]),
        .wr_addr      (wr_addr[2*c+:2]),
        .wr_data      (wr_data[2*c+:2]),
        .wr_last      (wr_last[2*c+:2]),
        .wr_peak      (wr_peak[2*c+:2]),
        .wr_energy_len(wr_energy_len[2*c+:2]),
        .wr_pop       (wr_pop[2*c+:2]),
        .cap_we       (cap_wr.we[c]),
        .cap_half     (cap_wr.half[c]),
        .cap_addr     (cap_wr.addr[c]),
        .cap_data     (cap_wr.data[c]),
        .half_state   (half.state[c]),
        .take_req     (take_req[c]),
        .take_half    (take_half[c]),
        .take_grant   (take_grant[c]),
        .done_req     (done_req[c]),
        .done_half    (done_half[c]),
        .done_grant   (done_grant[c]),
        .free_req     (free_req[c]),
        .free_half    (free_half[c]),
        .free_grant   (free_grant[c]),
        .job_valid    (fft_job.valid[c]),
        .job          (fft_job.job[c]),
        .job_ready    (fft_job.ready[c]),
        .evt_valid    (evt_valid[c]),
        .evt          (evt[c]),
        .evt_pop      (evt_pop[c]),
        .stream_error (stat.stream_error[c]),
        .overrun      (stat.overrun[c])
    );
  end

  // half requests
  // The capture memory takes one front-end request per cycle. Done requests go first because
  // their transform job is already queued, then frees, then takes, and the cells take turns.
  logic [NumCells-1:0] half_req;
  logic [NumCells-1:0] half_grant;
  logic half_turn_q;
  logic half_cell;
  logic pick_done;
  logic pick_free;

  assign pick_done = |done_req;
  assign pick_free = !pick_done && (|free_req);
  assign half_req = pick_done ? done_req : (pick_free ? free_req : take_req);
  assign half_cell = half_req[1] && (half_turn_q || !half_req[0]);
  assign half_grant = (|half_req) ? (half_cell ? 2'b10 : 2'b01) : 2'b00;

  assign done_grant = pick_done ? half_grant : 2'b00;
  assign free_grant = pick_free ? half_grant : 2'b00;
  assign take_grant = (!pick_done && !pick_free) ? half_grant : 2'b00;

  assign half.fe_take = |take_grant;
  assign half.fe_take_cell = cell_t'(half_cell);
  assign half.fe_take_half = take_half[half_cell];
  assign half.fe_done = |done_grant;
  assign half.fe_done_cell = cell_t'(half_cell);
  assign half.fe_done_half = done_half[half_cell];
  assign half.fe_free = |free_grant;
  assign half.fe_free_cell = cell_t'(half_cell);
  assign half.fe_free_half = free_half[half_cell];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_turn_q <= 1'b0;
    end else if (|half_req) begin
      half_turn_q <= !half_cell;
    end
  end

  // capture events
  logic evt_out_valid_q;
  cap_evt_t evt_out_q;
  logic evt_turn_q;
  logic evt_cell;
  logic evt_load;

  assign evt_cell = evt_valid[1] && (evt_turn_q || !evt_valid[0]);
  assign evt_load = (|evt_valid) && (!evt_out_valid_q || cap_evt.ready);
  assign evt_pop  = evt_load ? (evt_cell ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_out_valid_q <= 1'b0;
      evt_turn_q <= 1'b0;
    end else begin
      if (evt_load) begin
        evt_out_valid_q <= 1'b1;
        evt_turn_q <= !evt_cell;
      end else if (cap_evt.ready) begin
        evt_out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (evt_load) begin
      evt_out_q <= evt[evt_cell];
    end
  end

  assign cap_evt.valid = evt_out_valid_q;
  assign cap_evt.evt   = evt_out_q;

  // the transform drops the queued jobs of an aborting cell
  assign fft_job.cell_abort = arm.cell_abort;

endmodule
