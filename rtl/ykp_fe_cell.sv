module ykp_fe_cell
  import ykp_pkg::*;
#(
    parameter int unsigned Cell = 0
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // arm and abort
    input  logic                                        arm_valid,
    output logic                                        arm_ready,
    input  slot_t                                       arm_slot,
    input  occ_cfg_t                                    arm_cfg,
    input  logic                                        cell_abort,
    output logic                                        marker,
    output subframe_t                                   subframe,
    // beats of the cell's two lanes
    input  logic        [          1:0]                 beat_valid,
    input  logic        [          1:0]                 beat_ctx,
    input  logic        [          1:0]                 beat_marker,
    output logic        [          1:0]                 feed,
    output logic        [          1:0]                 feed_first,
    output logic        [          1:0][    PhaseW-1:0] feed_freq,
    output logic        [          1:0]                 feed_short,
    output logic        [          1:0][           1:0] keep,
    output logic                                        flush,
    output logic                                        cap_short,
    output logic                                        cap_two_reps,
    // write queues of the two lanes
    input  logic        [          1:0]                 wr_valid,
    input  logic        [          1:0]                 wr_rep,
    input  logic        [          1:0]                 wr_bank,
    input  logic        [          1:0][ BankAddrW-1:0] wr_addr,
    input  logic        [          1:0][     WordW-1:0] wr_data,
    input  logic        [          1:0]                 wr_last,
    input  logic        [          1:0][   SampleW-2:0] wr_peak,
    input  logic        [          1:0][EnergyLenW-1:0] wr_energy_len,
    output logic        [          1:0]                 wr_pop,
    // capture memory writes
    output logic        [ NumBanks-1:0]                 cap_we,
    output half_t                                       cap_half,
    output logic        [ NumBanks-1:0][ BankAddrW-1:0] cap_addr,
    output logic        [ NumBanks-1:0][     WordW-1:0] cap_data,
    // half ownership
    input  half_state_e [NumHalves-1:0]                 half_state,
    output logic                                        take_req,
    output half_t                                       take_half,
    input  logic                                        take_grant,
    output logic                                        done_req,
    output half_t                                       done_half,
    input  logic                                        done_grant,
    output logic                                        free_req,
    output half_t                                       free_half,
    input  logic                                        free_grant,
    // transform jobs and capture events
    output logic                                        job_valid,
    output fft_job_t                                    job,
    input  logic                                        job_ready,
    output logic                                        evt_valid,
    output cap_evt_t                                    evt,
    input  logic                                        evt_pop,
    output logic                                        stream_error,
    output logic                                        overrun
);

  localparam int unsigned Streams = NumAntennas;
  localparam int unsigned SampleCountW = 21;
  localparam int unsigned PeakW = SampleW - 1;
  localparam int unsigned JobDepth = 4;

  // filter lead before the first kept sample, in input samples
  localparam logic [SampleCountW-1:0] LeadLong = 21'd275;
  localparam logic [SampleCountW-1:0] LeadShort = 21'd107;
  // first filtered sample to the last sample a capture needs
  localparam logic [SampleCountW-1:0] SpanLongOne = 21'd25080;
  localparam logic [SampleCountW-1:0] SpanLongTwo = 21'd49656;
  localparam logic [SampleCountW-1:0] SpanShort = 21'd4288;
  localparam logic [SampleCountW-1:0] DeadlineMargin = 21'd30720;
  // nominal antenna samples per cycle: 48/125 (30.72 Msps at 80 MHz)
  localparam logic [6:0] RateStep = 7'd48;
  localparam logic [6:0] RateModulo = 7'd125;

  // stream signals
  logic marker0;
  logic [Streams-1:0] start_from_capture;
  logic [Streams-1:0] same_cycle;
  logic [Streams-1:0] confirm;
  logic [Streams-1:0] final_written;
  logic skew_error;

  // subframe count
  subframe_t subframe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      subframe_q <= '1;
    end else if (marker0) begin
      subframe_q <= subframe_q + 1'b1;
    end
  end

  assign marker   = marker0;
  assign subframe = subframe_q;

  // armed occasion
  logic armed_q;
  slot_t armed_slot_q;
  subframe_t armed_start_q;
  logic armed_short_q;
  logic armed_two_q;
  logic [PhaseW-1:0] armed_freq_q;
  logic [SampleCountW-1:0] armed_sum_q;
  logic [SampleCountW-1:0] armed_first;
  logic arm_take;
  logic [SampleCountW:0] arm_first_wide;

  // tag, thresholds and detection settings are not used here
  logic unused_cfg;
  assign unused_cfg = ^{arm_cfg.tag, arm_cfg.ncs, arm_cfg.root_count, arm_cfg.thresh_a,
                        arm_cfg.thresh_b, arm_cfg.sidelobe, arm_cfg.pre_thresh, arm_cfg.budget,
                        arm_cfg.guard};

  assign arm_ready = rst_n && !armed_q;
  assign arm_take = arm_valid && arm_ready;
  // The offset and CP length are added as a carry select, and the lead is taken off after
  // the arm register, to keep the path from the arm port short.
  localparam int unsigned SumLowW = 11;
  localparam int unsigned SumHighW = SampleCountW - SumLowW;

  logic [SumLowW:0] arm_sum_low;
  logic [SumHighW-1:0] arm_sum_high0;
  logic [SumHighW-1:0] arm_sum_high1;
  logic [SampleCountW-1:0] arm_sum;

  assign arm_sum_low = {1'b0, arm_cfg.sample_offset[SumLowW-1:0]} +
      {1'b0, arm_cfg.cp_length[SumLowW-1:0]};
  assign arm_sum_high0 = SumHighW'(arm_cfg.sample_offset[OffsetW-1:SumLowW]) +
      SumHighW'(arm_cfg.cp_length[CpLenW-1:SumLowW]);
  assign arm_sum_high1 = SumHighW'(arm_cfg.sample_offset[OffsetW-1:SumLowW]) +
      SumHighW'(arm_cfg.cp_length[CpLenW-1:SumLowW]) + 1'b1;
  assign arm_sum = {arm_sum_low[SumLowW] ? arm_sum_high1 : arm_sum_high0, arm_sum_low[SumLowW-1:0]};

  assign arm_first_wide = {1'b0, armed_sum_q} - {1'b0, (armed_short_q ? LeadShort : LeadLong)};
  assign armed_first = arm_first_wide[SampleCountW] ? '0 : arm_first_wide[SampleCountW-1:0];

  // the clamp to the marker sample, compared on the sum to keep the subtractor off the stream
  // start path
  logic armed_first_zero;
  assign armed_first_zero = armed_short_q ? (armed_sum_q <= LeadShort) : (armed_sum_q <= LeadLong);

  logic  armed_next;
  logic  armed_next_q;
  logic  start_now;
  logic  start_skip;
  logic  start_overrun;
  logic  start_capture;
  logic  cap_active_q;
  half_t next_half_q;
  half_t second_half;

  function automatic logic half_busy(input half_state_e value);
    return (value == HalfTransform) || (value == HalfCapture);
  endfunction

  assign second_half = next_half_q + 1'b1;
  assign armed_next = armed_next_q;
  assign start_now = marker0 && armed_next && !cell_abort;

  // The capture in progress keeps running when the next occasion starts during it. The new
  // occasion takes no halves and is reported incomplete at its own deadline (ykp_fe_skip).
  assign start_skip = start_now && cap_active_q;
  assign start_overrun = start_now && !cap_active_q && (half_busy(
      half_state[next_half_q]
  ) || (armed_two_q && half_busy(
      half_state[second_half]
  )));
  assign start_capture = start_now && !cap_active_q && !start_overrun;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (arm_take) begin
      armed_q <= 1'b1;
    end else if (start_now || cell_abort) begin
      armed_q <= 1'b0;
    end
  end

  // start match registered ahead, from the next values of the armed start and the count
  subframe_t subframe_ahead_q;
  subframe_t subframe_ahead_next;
  subframe_t armed_start_next;
  logic armed_valid_next;

  assign subframe_ahead_next = marker0 ? subframe_ahead_q + 1'b1 : subframe_ahead_q;
  assign armed_start_next = arm_take ? arm_cfg.start_subframe : armed_start_q;
  assign armed_valid_next = arm_take || (armed_q && !start_now && !cell_abort);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      subframe_ahead_q <= '0;
      armed_next_q <= 1'b0;
    end else begin
      subframe_ahead_q <= subframe_ahead_next;
      armed_next_q <= armed_valid_next && (armed_start_next == subframe_ahead_next);
    end
  end

  // the first filtered sample clamps at the marker sample
  always_ff @(posedge clk) begin
    if (arm_take) begin
      armed_slot_q  <= arm_slot;
      armed_start_q <= arm_cfg.start_subframe;
      armed_short_q <= arm_cfg.short_seq;
      armed_two_q   <= arm_cfg.two_reps && !arm_cfg.short_seq;
      armed_freq_q  <= arm_cfg.freq_shift;
      armed_sum_q   <= arm_sum;
    end
  end

  // capture record
  slot_t cap_slot_q;
  half_t cap_half0_q;
  logic cap_two_q;
  logic cap_short_q;
  logic [PhaseW-1:0] cap_freq_q;
  logic [SampleCountW-1:0] cap_first_q;
  logic [SampleCountW-1:0] cap_end_q;
  logic [SampleCountW-1:0] cap_deadline_q;
  logic cap_fresh_q;
  logic [1:0] take_pend_q;
  logic [1:0] taken_q;
  logic [1:0] rep_done_q;
  logic [1:0][Streams-1:0] ant_done_q;
  logic [Streams-1:0][PeakW-1:0] peak_q;
  logic [Streams-1:0][EnergyLenW-1:0] energy_len_q;
  logic [Streams-1:0] started_q;
  logic [SampleCountW-1:0] elapsed_q;
  logic [6:0] rate_q;
  logic final_rep;

  assign final_rep = cap_two_q;
  assign cap_short = cap_short_q;
  assign cap_two_reps = cap_two_q;

  // close of a capture that has not completed
  logic close_abort;
  logic close_late;
  logic close;
  logic [1:0] taken_now;
  logic [1:0] take_grant_rep;

  assign take_grant_rep = take_grant ? (take_pend_q[0] ? 2'b01 : 2'b10) : 2'b00;
  assign taken_now = taken_q | take_grant_rep;
  assign close_abort = cell_abort && cap_active_q;
  // The deadline settles two cycles after the start. Until then it holds the last capture's
  // value, or a value never written after reset, so the compare waits for the first sample tick.
  assign close_late = cap_active_q && !cell_abort && (elapsed_q != '0) &&
      (elapsed_q == cap_deadline_q);
  assign close = close_abort || close_late;

  // repetition complete: all four antennas written
  logic [1:0] rep_complete;
  logic complete_any;
  logic complete_rep;
  logic capture_complete;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      rep_complete[r] = cap_active_q && !close && (&ant_done_q[r]) && !rep_done_q[r];
    end
  end

  assign complete_any = |rep_complete;
  assign complete_rep = rep_complete[1];
  assign capture_complete = complete_any && (complete_rep == final_rep);

  // stream contexts and skew checks
  ykp_fe_streams #(
      .SampleCountW(SampleCountW)
  ) u_streams (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_valid        (beat_valid),
      .beat_ctx          (beat_ctx),
      .beat_marker       (beat_marker),
      .cell_abort        (cell_abort),
      .armed_next        (armed_next),
      .armed_first       (armed_first),
      .armed_first_zero  (armed_first_zero),
      .armed_freq        (armed_freq_q),
      .armed_short       (armed_short_q),
      .armed_two         (armed_two_q),
      .start_capture     (start_capture),
      .cap_active        (cap_active_q),
      .cap_fresh         (cap_fresh_q),
      .cap_started       (started_q),
      .cap_first         (cap_first_q),
      .cap_freq          (cap_freq_q),
      .cap_short         (cap_short_q),
      .cap_two           (cap_two_q),
      .close             (close),
      .final_written     (final_written),
      .marker0           (marker0),
      .start_from_capture(start_from_capture),
      .same_cycle        (same_cycle),
      .confirm           (confirm),
      .skew_error        (skew_error),
      .feed              (feed),
      .feed_first        (feed_first),
      .feed_freq         (feed_freq),
      .feed_short        (feed_short),
      .keep              (keep)
  );

  // capture record update
  logic [Streams-1:0] written_last;
  logic [1:0] written_rep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_active_q <= 1'b0;
      cap_fresh_q <= 1'b0;
      take_pend_q <= '0;
      taken_q <= '0;
      rep_done_q <= '0;
      ant_done_q <= '0;
      started_q <= '0;
      elapsed_q <= '0;
      rate_q <= '0;
      next_half_q <= '0;
    end else begin
      if (marker0) begin
        cap_fresh_q <= 1'b0;
      end
      if ({1'b0, rate_q} + {1'b0, RateStep} >= {1'b0, RateModulo}) begin
        rate_q <= rate_q + RateStep - RateModulo;
        elapsed_q <= elapsed_q + 1'b1;
      end else begin
        rate_q <= rate_q + RateStep;
      end
      take_pend_q <= take_pend_q & ~take_grant_rep;
      taken_q <= taken_now;
      for (int r = 0; r < 2; r++) begin
        for (int a = 0; a < Streams; a++) begin
          if (written_last[a] && written_rep[r]) begin
            ant_done_q[r][a] <= 1'b1;
          end
        end
        if (rep_complete[r]) begin
          rep_done_q[r] <= 1'b1;
        end
      end
      started_q <= started_q | start_from_capture | confirm;
      if (close || capture_complete) begin
        cap_active_q <= 1'b0;
        take_pend_q  <= '0;
      end
      if (start_capture) begin
        cap_active_q <= 1'b1;
        cap_fresh_q <= 1'b1;
        take_pend_q <= {armed_two_q, 1'b1};
        taken_q <= '0;
        rep_done_q <= '0;
        ant_done_q <= '0;
        started_q <= 4'b0001 | (4'b1110 & same_cycle) | confirm;
        elapsed_q <= '0;
        rate_q <= '0;
        next_half_q <= armed_two_q ? next_half_q + 2'd2 : next_half_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_capture) begin
      cap_slot_q  <= armed_slot_q;
      cap_half0_q <= next_half_q;
      cap_two_q   <= armed_two_q;
      cap_short_q <= armed_short_q;
      cap_freq_q  <= armed_freq_q;
      cap_first_q <= armed_first;
    end
    cap_end_q <= cap_first_q + (cap_short_q ? SpanShort : (cap_two_q ? SpanLongTwo : SpanLongOne));
    cap_deadline_q <= cap_end_q + DeadlineMargin;
  end

  // flush the lanes one cycle after a close
  logic flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= close;
    end
  end

  assign flush = flush_q;

  // merge of the two lanes' writes, one word per cycle
  logic rr_q;
  logic pick;
  logic pick_valid;
  logic [Streams-1:0] pick_last;

  assign pick = (wr_valid[1] && (rr_q || !wr_valid[0])) ? 1'b1 : 1'b0;
  assign pick_valid = (|wr_valid) && !close && !flush_q;
  assign wr_pop = pick_valid ? (pick ? 2'b10 : 2'b01) : 2'b00;

  always_comb begin
    for (int a = 0; a < Streams; a++) begin
      pick_last[a] = pick_valid && wr_last[pick] && (2 * int'(pick) + int'(wr_bank[pick]) == a);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= 1'b0;
      cap_we <= '0;
      written_last <= '0;
      written_rep <= '0;
    end else begin
      if (pick_valid) begin
        rr_q <= !pick;
      end
      cap_we <= pick_valid ? (wr_bank[pick] ? 2'b10 : 2'b01) : 2'b00;
      written_last <= pick_last;
      written_rep <= wr_rep[pick] ? 2'b10 : 2'b01;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      cap_half <= cap_half0_q + half_t'(wr_rep[pick]);
      cap_addr[wr_bank[pick]] <= wr_addr[pick];
      cap_data[wr_bank[pick]] <= wr_data[pick];
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < Streams; a++) begin
      if (pick_last[a]) begin
        peak_q[a] <= wr_peak[pick];
        energy_len_q[a] <= wr_energy_len[pick];
      end
    end
  end

  assign final_written = written_last & {Streams{written_rep[final_rep]}};

  // half requests
  logic reclaim_pend_q;
  logic [NumHalves-1:0] done_pend_q;
  logic [NumHalves-1:0] free_pend_q;
  logic [NumHalves-1:0] done_set;
  logic [NumHalves-1:0] free_set;
  logic [NumHalves-1:0] done_clear;
  logic [NumHalves-1:0] free_clear;
  half_t complete_half;

  assign complete_half = cap_half0_q + half_t'(complete_rep);

  always_comb begin
    done_set = '0;
    free_set = '0;
    if (complete_any) begin
      done_set[complete_half] = 1'b1;
    end
    if (close) begin
      for (int r = 0; r < 2; r++) begin
        if (taken_now[r] && !rep_done_q[r]) begin
          free_set[cap_half0_q+half_t'(r)] = 1'b1;
        end
      end
    end
  end

  function automatic half_t lowest(input logic [NumHalves-1:0] mask);
    for (int h = 0; h < NumHalves; h++) begin
      if (mask[h]) begin
        return half_t'(h);
      end
    end
    return '0;
  endfunction

  assign take_req  = (|take_pend_q) && !reclaim_pend_q;
  assign take_half = take_pend_q[0] ? cap_half0_q : cap_half0_q + 1'b1;
  assign done_req  = |done_pend_q;
  assign done_half = lowest(done_pend_q);
  assign free_req  = |free_pend_q;
  assign free_half = lowest(free_pend_q);

  always_comb begin
    done_clear = '0;
    free_clear = '0;
    if (done_grant) begin
      done_clear[done_half] = 1'b1;
    end
    if (free_grant) begin
      free_clear[free_half] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pend_q <= '0;
      free_pend_q <= '0;
    end else begin
      done_pend_q <= (done_pend_q & ~done_clear) | done_set;
      free_pend_q <= (free_pend_q & ~free_clear) | free_set;
    end
  end

  // transform jobs
  fft_job_t job_in;
  logic job_empty;
  logic unused_job_full;

  always_comb begin
    job_in = '0;
    job_in.cell_id = CellW'(Cell);
    job_in.slot = cap_slot_q;
    job_in.half = complete_half;
    job_in.rep = complete_rep;
    job_in.short_seq = cap_short_q;
    for (int a = 0; a < Streams; a++) begin
      job_in.peak[a] = {1'b0, peak_q[a]};
      job_in.energy_len[a] = energy_len_q[a];
    end
  end

  ykp_fe_fifo #(
      .Width($bits(fft_job_t)),
      .Depth(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (complete_any),
      .push_data(job_in),
      .pop      (job_valid && job_ready),
      .pop_data (job),
      .empty    (job_empty),
      .full     (unused_job_full)
  );

  assign job_valid = !job_empty;

  // capture events, held as pending flags and sent in a fixed priority
  logic done_evt_q;
  logic incomplete_evt_q;
  logic skip_evt;
  logic skip_pop;
  slot_t skip_slot;
  logic overrun_evt_q;
  logic abort_cap_evt_q;
  logic abort_arm_evt_q;
  half_t reclaim_half_q;
  slot_t reclaim_slot_q;
  slot_t done_slot_q;
  slot_t incomplete_slot_q;
  slot_t overrun_slot_q;
  slot_t abort_cap_slot_q;
  slot_t abort_arm_slot_q;
  logic [1:0] done_handed_q;
  logic [1:0] incomplete_handed_q;
  logic [1:0] abort_cap_handed_q;
  logic take_reclaims;

  assign take_reclaims = take_grant && (half_state[take_half] == HalfCorrelate);

  // occasions not captured
  ykp_fe_skip #(
      .SampleCountW(SampleCountW)
  ) u_skip (
      .clk       (clk),
      .rst_n     (rst_n),
      .cell_abort(cell_abort),
      .skip      (start_skip),
      .skip_slot (armed_slot_q),
      .skip_first(armed_first),
      .skip_short(armed_short_q),
      .skip_two  (armed_two_q),
      .evt_valid (skip_evt),
      .evt_slot  (skip_slot),
      .evt_pop   (skip_pop)
  );

  assign skip_pop = evt_pop && !reclaim_pend_q && !done_evt_q && !incomplete_evt_q && skip_evt;

  always_comb begin
    evt = '0;
    evt.cell_id = CellW'(Cell);
    evt_valid = 1'b1;
    if (reclaim_pend_q) begin
      evt.kind = CapReclaim;
      evt.slot = reclaim_slot_q;
      evt.half = reclaim_half_q;
    end else if (done_evt_q) begin
      evt.kind   = CapDone;
      evt.slot   = done_slot_q;
      evt.handed = done_handed_q;
    end else if (incomplete_evt_q) begin
      evt.kind   = CapIncomplete;
      evt.slot   = incomplete_slot_q;
      evt.handed = incomplete_handed_q;
    end else if (skip_evt) begin
      evt.kind = CapIncomplete;
      evt.slot = skip_slot;
    end else if (overrun_evt_q) begin
      evt.kind = CapOverrun;
      evt.slot = overrun_slot_q;
    end else if (abort_cap_evt_q) begin
      evt.kind   = CapAborted;
      evt.slot   = abort_cap_slot_q;
      evt.handed = abort_cap_handed_q;
    end else if (abort_arm_evt_q) begin
      evt.kind = CapAborted;
      evt.slot = abort_arm_slot_q;
    end else begin
      evt_valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reclaim_pend_q <= 1'b0;
      done_evt_q <= 1'b0;
      incomplete_evt_q <= 1'b0;
      overrun_evt_q <= 1'b0;
      abort_cap_evt_q <= 1'b0;
      abort_arm_evt_q <= 1'b0;
    end else begin
      if (evt_pop) begin
        if (reclaim_pend_q) begin
          reclaim_pend_q <= 1'b0;
        end else if (done_evt_q) begin
          done_evt_q <= 1'b0;
        end else if (incomplete_evt_q) begin
          incomplete_evt_q <= 1'b0;
        end else if (skip_evt) begin
          // popped in the skip unit
        end else if (overrun_evt_q) begin
          overrun_evt_q <= 1'b0;
        end else if (abort_cap_evt_q) begin
          abort_cap_evt_q <= 1'b0;
        end else begin
          abort_arm_evt_q <= 1'b0;
        end
      end
      if (take_reclaims) begin
        reclaim_pend_q <= 1'b1;
      end
      if (capture_complete) begin
        done_evt_q <= 1'b1;
      end
      if (close_late) begin
        incomplete_evt_q <= 1'b1;
      end
      if (start_overrun) begin
        overrun_evt_q <= 1'b1;
      end
      if (close_abort) begin
        abort_cap_evt_q <= 1'b1;
      end
      if (cell_abort && armed_q) begin
        abort_arm_evt_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_reclaims) begin
      reclaim_half_q <= take_half;
      reclaim_slot_q <= cap_slot_q;
    end
    if (capture_complete) begin
      done_slot_q   <= cap_slot_q;
      done_handed_q <= {cap_two_q, 1'b1};
    end
    if (close_late) begin
      incomplete_slot_q   <= cap_slot_q;
      incomplete_handed_q <= rep_done_q;
    end
    if (start_overrun) begin
      overrun_slot_q <= armed_slot_q;
    end
    if (close_abort) begin
      abort_cap_slot_q   <= cap_slot_q;
      abort_cap_handed_q <= rep_done_q;
    end
    if (cell_abort && armed_q) begin
      abort_arm_slot_q <= armed_slot_q;
    end
  end

  // status pulses
  logic stream_error_q;
  logic overrun_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_error_q <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      stream_error_q <= skew_error;
      overrun_q <= start_overrun;
    end
  end

  assign stream_error = stream_error_q;
  assign overrun = overrun_q;

endmodule
