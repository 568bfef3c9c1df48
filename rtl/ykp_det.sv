module ykp_det
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_pdp_done_if.det done,
    ykp_pdp_rd_if.det pdp_rd,
    ykp_slot_if.reader slot,
    ykp_release_if.det releases,
    ykp_rec_if.det rec
);

  localparam int unsigned SetupCycles = 20;
  localparam int unsigned DrainCycles = 7;
  localparam int unsigned NoiseCycles = PdpW + 2;
  localparam int unsigned EvalDrainCycles = 21;
  localparam int unsigned StepW = 6;
  localparam int unsigned BaseW = RootPosW + NzcW;
  localparam int unsigned GroupW = CountPtsW + PdpW;
  localparam int unsigned CountSlotW = RootCountW;
  localparam logic [BoundW-1:0] NoBound = '1;

  typedef enum logic [3:0] {
    DetIdle,
    DetSetup,
    DetSeek,
    DetPass,
    DetDrain,
    DetNoise,
    DetEval,
    DetFinish,
    DetSummary,
    DetRelease
  } det_state_e;

  det_state_e state_q;
  logic [StepW-1:0] step_q;
  logic [WordAddrW-1:0] word_q;
  logic [WordAddrW-1:0] addr_q;
  logic [WindowCountW-1:0] read_q;

  // root and occasion configuration, taken at accept
  pdp_done_t job_q;
  logic [NzcW-1:0] ncs_q;
  logic [FactorW-1:0] thresh_a_q;
  logic [ThreshBW-1:0] thresh_b_q;
  logic [FactorW-1:0] sidelobe_q;
  logic [FactorW-1:0] pre_thresh_q;
  logic [GuardW-1:0] guard_cfg_q;
  logic [TagW-1:0] tag_q;
  subframe_t subframe_q;

  occ_cfg_t accept_cfg;
  logic accept;

  assign accept_cfg = slot.cfg[done.done.cell_id][done.done.slot];
  assign done.ready = rst_n && (state_q == DetIdle);
  assign accept = done.valid && done.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= done.done;
      ncs_q <= accept_cfg.ncs;
      thresh_a_q <= accept_cfg.thresh_a;
      thresh_b_q <= accept_cfg.thresh_b;
      sidelobe_q <= accept_cfg.sidelobe;
      pre_thresh_q <= accept_cfg.pre_thresh;
      guard_cfg_q <= accept_cfg.guard;
      tag_q <= accept_cfg.tag;
      subframe_q <= accept_cfg.start_subframe;
    end
  end

  // sizes of the current root
  logic [BoundW-1:0] half_points;

  assign half_points = job_q.short_seq ? BoundW'(FftShort / 2) : BoundW'(FftLong / 2);

  // windows and thresholds of the root
  logic [BaseW-1:0] base_q;
  logic [WindowCountW-1:0] windows_q;
  logic [ScaledW-1:0] top_scaled_q;
  logic [ScaledW-1:0] ncs_scaled_q;
  logic [BoundW-1:0] ncs_bound;
  logic [GuardW-1:0] guard_q;
  logic [LimitW-1:0] limit_q;
  logic [ThreshProdW-1:0] thresh_a_sum_q;
  logic [LimitW-1:0] b_level_q;
  logic [FactorW-1:0] tolerance;
  logic [PdpSumW-1:0] noise_sum_q;

  ykp_det_setup u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept        (accept),
      .setup         (state_q == DetSetup),
      .noise         (state_q == DetNoise),
      .step          (step_q),
      .job           (job_q),
      .ncs           (ncs_q),
      .thresh_a      (thresh_a_q),
      .thresh_b      (thresh_b_q),
      .sidelobe      (sidelobe_q),
      .pre_thresh    (pre_thresh_q),
      .guard_cfg     (guard_cfg_q),
      .noise_sum     (noise_sum_q),
      .base_q        (base_q),
      .windows_q     (windows_q),
      .top_scaled_q  (top_scaled_q),
      .ncs_scaled_q  (ncs_scaled_q),
      .ncs_bound     (ncs_bound),
      .guard_q       (guard_q),
      .limit_q       (limit_q),
      .thresh_a_sum_q(thresh_a_sum_q),
      .b_level_q     (b_level_q),
      .tolerance     (tolerance)
  );

  // first word of the pass, the guard before the end of the buffer
  logic [WordAddrW-1:0] guard_word;

  assign guard_word = (guard_q == '0) ? '0 : WordAddrW'(half_points - BoundW'(guard_q));

  // window lanes: lane 0 takes points 0..M/2-1, lane 1 points M/2..M-1
  logic lane_init;
  logic seek_step;
  logic [1:0][BoundW-1:0] lane_bound;
  logic [1:0] lane_point_valid;
  logic [1:0][PointW-1:0] lane_index;
  pdp_t [1:0] lane_prev;
  pdp_t [1:0] lane_value;
  pdp_t [1:0] lane_next;
  logic lane_flush;
  logic table_rd_en;
  logic [WindowW-1:0] table_rd_addr;
  window_t [1:0] table_rd_data;
  logic [1:0][MaxWindows-1:0] table_valid;
  strong_t [1:0][1:0] lane_strongest;

  assign lane_init = (state_q == DetSetup) && (step_q == StepW'(SetupCycles - 1));
  assign seek_step = (state_q == DetSeek) && (lane_bound[1] <= half_points);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    ykp_det_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .init(lane_init),
        .init_window(windows_q != '0),
        .init_bound((ncs_q == '0 || windows_q == '0) ? NoBound : ncs_bound),
        .init_scaled(top_scaled_q),
        .windows(windows_q),
        .ncs_scaled(ncs_scaled_q),
        .seek_step(lane == 1 ? seek_step : 1'b0),
        .bound(lane_bound[lane]),
        .point_valid(lane_point_valid[lane]),
        .point_index(lane_index[lane]),
        .point_prev(lane_prev[lane]),
        .point_value(lane_value[lane]),
        .point_next(lane_next[lane]),
        .flush(lane_flush),
        .table_rd_en(table_rd_en),
        .table_rd_addr(table_rd_addr),
        .table_rd_data(table_rd_data[lane]),
        .table_valid(table_valid[lane]),
        .strongest(lane_strongest[lane])
    );
  end

  // control
  logic buf_free_q;
  logic slot_free_q;
  logic group_pass;
  logic evaluate_q;
  logic noise_last;
  logic eval_done;
  logic eval_reads_done;

  assign noise_last = (step_q == StepW'(NoiseCycles - 1));
  assign eval_reads_done = (read_q > windows_q);
  assign eval_done = eval_reads_done && (step_q == StepW'(EvalDrainCycles - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DetIdle;
      step_q <= '0;
      word_q <= '0;
      addr_q <= '0;
      read_q <= '0;
      buf_free_q <= 1'b0;
      slot_free_q <= 1'b0;
    end else begin
      buf_free_q  <= 1'b0;
      slot_free_q <= 1'b0;
      unique case (state_q)
        DetIdle: begin
          step_q <= '0;
          if (accept) state_q <= (done.done.kind == ItemEnd) ? DetSummary : DetSetup;
        end
        DetSetup: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(SetupCycles - 1)) state_q <= DetSeek;
        end
        DetSeek: begin
          word_q <= '0;
          addr_q <= guard_word;
          if (!seek_step) state_q <= DetPass;
        end
        DetPass: begin
          word_q <= word_q + 1'b1;
          addr_q <= (BoundW'(addr_q) == half_points - 1'b1) ? '0 : addr_q + 1'b1;
          step_q <= '0;
          if (BoundW'(word_q) == half_points - 1'b1) state_q <= DetDrain;
        end
        DetDrain: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(DrainCycles - 1)) begin
            buf_free_q <= 1'b1;
            step_q <= '0;
            state_q <= DetNoise;
          end
        end
        DetNoise: begin
          step_q <= step_q + 1'b1;
          read_q <= '0;
          if (noise_last) begin
            step_q  <= '0;
            state_q <= (group_pass && evaluate_q) ? DetEval : DetFinish;
          end
        end
        DetEval: begin
          if (!eval_reads_done) read_q <= read_q + 1'b1;
          else step_q <= step_q + 1'b1;
          if (eval_done) state_q <= DetFinish;
        end
        DetFinish: begin
          state_q <= DetIdle;
        end
        DetSummary: begin
          state_q <= DetRelease;
        end
        DetRelease: begin
          slot_free_q <= 1'b1;
          state_q <= DetIdle;
        end
        default: state_q <= DetIdle;
      endcase
    end
  end

  // pdp reads, one word of two points per cycle; word_q counts the rotated words and addr_q
  // trails it by the guard, so the first words come from the end of the buffer with their
  // halves swapped
  logic rd_swap;
  pdp_t [1:0] rd_data;

  assign pdp_rd.en = (state_q == DetPass);
  assign pdp_rd.cell_id = job_q.cell_id;
  assign pdp_rd.buffer = job_q.pdp_buf;
  assign pdp_rd.addr = addr_q;
  assign rd_swap = (word_q < WordAddrW'(guard_q));

  logic [PdpRdLat-1:0] rd_valid_q;
  logic [PdpRdLat-1:0] rd_swap_q;
  logic [PdpRdLat-1:0] rd_first_q;
  logic [PdpRdLat-1:0] rd_last_q;
  logic [PdpRdLat-1:0][WordAddrW-1:0] rd_word_q;
  logic point_valid_q;
  logic point_first_q;
  logic point_last_q;
  logic [WordAddrW-1:0] point_word_q;
  pdp_t [1:0] point_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      point_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= {rd_valid_q[PdpRdLat-2:0], pdp_rd.en};
      point_valid_q <= rd_valid_q[PdpRdLat-1];
    end
  end

  assign rd_data = rd_swap_q[PdpRdLat-1] ? {pdp_rd.rdata[0], pdp_rd.rdata[1]} : pdp_rd.rdata;

  always_ff @(posedge clk) begin
    rd_swap_q <= {rd_swap_q[PdpRdLat-2:0], rd_swap};
    rd_first_q <= {rd_first_q[PdpRdLat-2:0], (word_q == '0)};
    rd_last_q <= {rd_last_q[PdpRdLat-2:0], (BoundW'(word_q) == half_points - 1'b1)};
    rd_word_q <= {rd_word_q[PdpRdLat-2:0], word_q};
    point_first_q <= rd_first_q[PdpRdLat-1];
    point_last_q <= rd_last_q[PdpRdLat-1];
    point_word_q <= rd_word_q[PdpRdLat-1];
    point_q <= rd_data;
  end

  // noise, largest point and sum of the points below the pre-threshold
  localparam int unsigned NoiseLowW = PdpSumW / 2;
  localparam int unsigned NoiseHighW = PdpSumW - NoiseLowW;
  localparam int unsigned PointHighW = PdpW - NoiseLowW;

  logic [NoiseLowW:0] pair_low_q;
  logic [1:0][PointHighW-1:0] pair_high_parts_q;
  logic [1:0] pair_count_q;
  pdp_t pair_max_q;
  logic pair_valid_q;
  logic [CountPtsW-1:0] noise_count_q;
  pdp_t max_q;
  logic [1:0] below;

  always_ff @(posedge clk) begin
    below[0] <= ({1'b0, rd_data[0]} < limit_q);
    below[1] <= ({1'b0, rd_data[1]} < limit_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pair_valid_q <= 1'b0;
    else pair_valid_q <= point_valid_q;
  end

  always_ff @(posedge clk) begin
    pair_low_q <= (below[0] ? {1'b0, point_q[0][NoiseLowW-1:0]} : '0) +
        (below[1] ? {1'b0, point_q[1][NoiseLowW-1:0]} : '0);
    pair_high_parts_q[0] <= below[0] ? point_q[0][PdpW-1:NoiseLowW] : '0;
    pair_high_parts_q[1] <= below[1] ? point_q[1][PdpW-1:NoiseLowW] : '0;
    pair_count_q <= {1'b0, below[0]} + {1'b0, below[1]};
    pair_max_q <= (point_q[1] > point_q[0]) ? point_q[1] : point_q[0];
  end

  // the noise sum in two halves: the carries of the low half join the high half a cycle later,
  // which the drain phase covers
  logic [NoiseLowW:0] noise_low_next;
  logic [NoiseLowW-1:0] noise_low_q;
  logic [NoiseHighW-1:0] noise_high_q;
  logic noise_carry_q;
  logic [PointHighW+1:0] pair_high_q;
  logic noise_high_en_q;

  assign noise_low_next = {1'b0, noise_low_q} + (NoiseLowW + 1)'(pair_low_q[NoiseLowW-1:0]);
  assign noise_sum_q = {noise_high_q, noise_low_q};

  always_ff @(posedge clk) begin
    if (!rst_n) noise_high_en_q <= 1'b0;
    else noise_high_en_q <= pair_valid_q && state_q != DetSetup;
  end

  always_ff @(posedge clk) begin
    pair_high_q <= (PointHighW + 2)'(pair_high_parts_q[0]) + (PointHighW + 2)'(pair_high_parts_q[1]) +
        (PointHighW + 2)'(pair_low_q[NoiseLowW]);
    if (state_q == DetSetup) begin
      noise_low_q <= '0;
      noise_carry_q <= 1'b0;
      noise_count_q <= '0;
      max_q <= '0;
    end else if (pair_valid_q) begin
      noise_low_q   <= noise_low_next[NoiseLowW-1:0];
      noise_carry_q <= noise_low_next[NoiseLowW];
      noise_count_q <= noise_count_q + CountPtsW'(pair_count_q);
      if (pair_max_q > max_q) max_q <= pair_max_q;
    end
    if (state_q == DetSetup) begin
      noise_high_q <= '0;
    end else if (noise_high_en_q) begin
      noise_high_q <= noise_high_q + NoiseHighW'(pair_high_q) + NoiseHighW'(noise_carry_q);
    end
  end

  // lane inputs; the last point of each lane is taken once the run ends
  pdp_t [1:0] lane_cur_q;
  pdp_t [1:0] lane_prev_q;
  pdp_t [1:0] first_point_q;
  pdp_t [1:0] last_point_q;
  logic [WordAddrW-1:0] lane_word_q;
  logic tail_q;
  logic flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q  <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      tail_q  <= point_valid_q && point_last_q;
      flush_q <= tail_q;
    end
  end

  always_ff @(posedge clk) begin
    if (point_valid_q) begin
      lane_cur_q  <= point_q;
      lane_prev_q <= point_first_q ? '0 : lane_cur_q;
      lane_word_q <= point_word_q;
      if (point_first_q) first_point_q <= point_q;
      if (point_last_q) last_point_q <= point_q;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_input
    assign lane_point_valid[lane] = (point_valid_q && !point_first_q) || tail_q;
    assign lane_index[lane] = (lane == 0) ? PointW'(lane_word_q) :
        PointW'(lane_word_q) + PointW'(half_points);
    assign lane_prev[lane] = lane_prev_q[lane];
    assign lane_value[lane] = lane_cur_q[lane];
    assign lane_next[lane] = tail_q ? first_point_q[1-lane] : point_q[lane];
  end

  assign lane_flush = flush_q;

  // noise = floor(sum / count), one quotient bit per cycle
  logic [PdpW-1:0] quot_q;
  logic [PdpW-1:0] dividend_q;
  logic [CountPtsW-1:0] rem_q;
  logic [CountPtsW:0] rem_trial;
  pdp_t noise_q;

  assign rem_trial = {rem_q, dividend_q[PdpW-1]};

  always_ff @(posedge clk) begin
    if (state_q == DetDrain) begin
      rem_q <= CountPtsW'(noise_sum_q[PdpSumW-1:PdpW]);
      dividend_q <= noise_sum_q[PdpW-1:0];
      quot_q <= '0;
    end else if (state_q == DetNoise && step_q < StepW'(PdpW)) begin
      dividend_q <= {dividend_q[PdpW-2:0], 1'b0};
      if (rem_trial >= {1'b0, noise_count_q}) begin
        rem_q  <= CountPtsW'(rem_trial - {1'b0, noise_count_q});
        quot_q <= {quot_q[PdpW-2:0], 1'b1};
      end else begin
        rem_q  <= rem_trial[CountPtsW-1:0];
        quot_q <= {quot_q[PdpW-2:0], 1'b0};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DetNoise && noise_last) noise_q <= (noise_count_q == '0) ? '0 : quot_q;
  end

  // the root's two strongest windows from the four lane candidates, one per cycle. The window
  // across M/2 can come from both lanes and keeps its larger part.
  localparam int unsigned RankFirst = 1;
  localparam int unsigned RankSteps = 4;

  strong_t [1:0] strongest_q;
  strong_t candidate_q;
  logic [1:0] rank_step;
  logic rank_en_q;
  logic same_first;
  logic same_second;
  logic beats_first;
  logic beats_second;

  assign rank_step = 2'(step_q - StepW'(RankFirst));
  assign same_first = strongest_q[0].rank.valid &&
      candidate_q.rank.index == strongest_q[0].rank.index;
  assign same_second = strongest_q[1].rank.valid &&
      candidate_q.rank.index == strongest_q[1].rank.index;
  assign beats_first = stronger(candidate_q.rank, strongest_q[0].rank);
  assign beats_second = stronger(candidate_q.rank, strongest_q[1].rank);

  always_ff @(posedge clk) begin
    if (!rst_n) rank_en_q <= 1'b0;
    else
      rank_en_q <= (state_q == DetNoise) && (step_q >= StepW'(RankFirst)) &&
        (step_q < StepW'(RankFirst + RankSteps));
  end

  always_ff @(posedge clk) begin
    candidate_q <= lane_strongest[rank_step[1]][rank_step[0]];
  end

  // the second entry is never stronger than the first, so a larger part of the second window
  // only needs the test against the first
  always_ff @(posedge clk) begin
    if (!rst_n || state_q == DetSetup) begin
      strongest_q <= '0;
    end else if (rank_en_q && candidate_q.rank.valid) begin
      if (same_first) begin
        if (candidate_q.rank.peak > strongest_q[0].rank.peak) strongest_q[0] <= candidate_q;
      end else if (same_second) begin
        if (candidate_q.rank.peak > strongest_q[1].rank.peak) begin
          if (beats_first) begin
            strongest_q[0] <= candidate_q;
            strongest_q[1] <= strongest_q[0];
          end else begin
            strongest_q[1] <= candidate_q;
          end
        end
      end else if (beats_first) begin
        strongest_q[0] <= candidate_q;
        strongest_q[1] <= strongest_q[0];
      end else if (beats_second) begin
        strongest_q[1] <= candidate_q;
      end
    end
  end

  // group threshold on the largest point
  logic [GroupW-1:0] group_product;

  ykp_det_mult #(
      .AW(CountPtsW),
      .BW(PdpW)
  ) u_group_mult (
      .clk(clk),
      .a(noise_count_q),
      .b(max_q),
      .product(group_product)
  );

  assign group_pass = (ThreshProdW'({group_product, 8'h00}) >= thresh_a_sum_q);

  // a root with no point below the pre-threshold has no noise estimate and is not evaluated,
  // because its group test is 0 >= 0 for every point
  always_ff @(posedge clk) begin
    evaluate_q <= (windows_q != '0) && (noise_count_q != '0);
  end

  assign table_rd_en = (state_q == DetEval) && !eval_reads_done;

  logic out_valid;
  logic out_detect;
  logic [WindowW-1:0] out_index;
  pdp_t out_peak;
  logic [TaW-1:0] out_advance;

  ykp_det_readout u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .short_seq    (job_q.short_seq),
      .half_points  (half_points),
      .windows      (windows_q),
      .guard        (guard_q),
      .noise_count  (noise_count_q),
      .thresh_a_sum (thresh_a_sum_q),
      .b_level      (b_level_q),
      .tolerance    (tolerance),
      .sidelobe_off (sidelobe_q == '0),
      .strongest    (strongest_q),
      .last_point   (last_point_q),
      .table_rd_en  (table_rd_en),
      .read_index   (read_q),
      .table_rd_addr(table_rd_addr),
      .table_rd_data(table_rd_data),
      .table_valid  (table_valid),
      .out_valid    (out_valid),
      .out_detect   (out_detect),
      .out_index    (out_index),
      .out_peak     (out_peak),
      .out_advance  (out_advance)
  );

  // per-slot summary state
  logic [NumCells-1:0][NumSlots-1:0][CountSlotW-1:0] roots_done_q;
  logic [NumCells-1:0][NumSlots-1:0][CountSlotW-1:0] detections_q;
  pdp_t [NumCells-1:0][NumSlots-1:0] noise_max_q;
  pdp_t slot_noise_max_q;
  exp_t [NumCells-1:0][NumSlots-1:0] exp_q;
  logic detection;

  assign detection = out_valid && out_detect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roots_done_q <= '0;
      detections_q <= '0;
      noise_max_q <= '0;
      exp_q <= '0;
    end else if (state_q == DetSummary) begin
      roots_done_q[job_q.cell_id][job_q.slot] <= '0;
      detections_q[job_q.cell_id][job_q.slot] <= '0;
      noise_max_q[job_q.cell_id][job_q.slot] <= '0;
      exp_q[job_q.cell_id][job_q.slot] <= '0;
    end else begin
      if (detection) begin
        detections_q[job_q.cell_id][job_q.slot] <= detections_q[job_q.cell_id][job_q.slot] + 1'b1;
      end
      if (state_q == DetFinish) begin
        roots_done_q[job_q.cell_id][job_q.slot] <= roots_done_q[job_q.cell_id][job_q.slot] + 1'b1;
        exp_q[job_q.cell_id][job_q.slot] <= job_q.root_exp;
        if (noise_q > slot_noise_max_q) begin
          noise_max_q[job_q.cell_id][job_q.slot] <= noise_q;
        end
      end
    end
  end

  // the slot's largest noise so far, read while the root is in its noise phase
  always_ff @(posedge clk) begin
    if (state_q == DetNoise) slot_noise_max_q <= noise_max_q[job_q.cell_id][job_q.slot];
  end

  // records
  record_t detection_rec;
  record_t summary_rec;
  logic [RootPosW-1:0] preamble;

  assign preamble = RootPosW'(base_q) + RootPosW'(out_index);

  always_comb begin
    detection_rec = '0;
    detection_rec.rec_type = RecDetection;
    detection_rec.tag = tag_q;
    detection_rec.subframe = subframe_q;
    detection_rec.payload[0][5:0] = preamble;
    detection_rec.payload[0][13:8] = job_q.root_pos;
    detection_rec.payload[0][25:16] = job_q.root;
    detection_rec.payload[0][47:32] = out_advance;
    detection_rec.payload[1][31:0] = out_peak;
    detection_rec.payload[1][37:32] = job_q.root_exp;
    detection_rec.payload[2][31:0] = noise_q;
  end

  always_comb begin
    summary_rec = '0;
    summary_rec.rec_type = RecSummary;
    summary_rec.tag = tag_q;
    summary_rec.subframe = subframe_q;
    summary_rec.payload[0][2:0] = job_q.status;
    summary_rec.payload[0][14:8] = roots_done_q[job_q.cell_id][job_q.slot];
    summary_rec.payload[0][22:16] = detections_q[job_q.cell_id][job_q.slot];
    summary_rec.payload[1][31:0] = noise_max_q[job_q.cell_id][job_q.slot];
    summary_rec.payload[1][37:32] = exp_q[job_q.cell_id][job_q.slot];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rec.det_valid <= 1'b0;
    else rec.det_valid <= detection || (state_q == DetSummary);
  end

  always_ff @(posedge clk) begin
    rec.det_cell <= job_q.cell_id;
    rec.det_rec  <= (state_q == DetSummary) ? summary_rec : detection_rec;
  end

  // releases
  assign releases.buf_free   = buf_free_q;
  assign releases.buf_cell   = job_q.cell_id;
  assign releases.buf_index  = job_q.pdp_buf;
  assign releases.slot_free  = slot_free_q;
  assign releases.slot_cell  = job_q.cell_id;
  assign releases.slot_index = job_q.slot;

  logic unused_fields;
  assign unused_fields = ^{job_q.kind, lane_bound[0], base_q[BaseW-1:RootPosW], accept_cfg.budget, accept_cfg.root_count,
                           accept_cfg.two_reps, accept_cfg.short_seq, accept_cfg.freq_shift,
                           accept_cfg.cp_length, accept_cfg.sample_offset};

endmodule
