module ykp_decim_final
  import ykp_fe_coef_pkg::*;
#(
    parameter int unsigned InW   = 18,
    parameter int unsigned OutW  = 16,
    parameter int unsigned Shift = 19
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic        [     1:0]          in_valid,
    input  logic        [     1:0]          in_ctx,
    input  logic        [     1:0]          in_first,
    input  logic        [     1:0]          in_short,
    input  logic        [     1:0][InW-1:0] in_i,
    input  logic        [     1:0][InW-1:0] in_q,
    output logic        [     1:0]          out_valid,
    output logic                            out_ctx,
    output logic                            out_first,
    output logic signed [OutW-1:0]          out_i,
    output logic signed [OutW-1:0]          out_q
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned Contexts = 2;
  localparam int unsigned Slots = 3;
  localparam int unsigned GroupW = 5;
  localparam int unsigned AddrW = GroupW + 1;
  localparam int unsigned Entries = 1 << AddrW;
  localparam int unsigned FillW = 6;
  localparam int unsigned TapW = 6;
  localparam int unsigned IterW = 4;
  localparam int unsigned LongIters = ((LongTaps + 1) / 2 + Slots - 1) / Slots;
  localparam int unsigned ShortIters = ((ShortTaps + 1) / 2 + 1) / 2;
  localparam int unsigned LongMirror = (LongTaps - 3) / 3;
  localparam int unsigned ShortMirror = (ShortTaps - 3) / 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SampleBits = 2 * InW;
  localparam int unsigned WordW = Slots * SampleBits;
  localparam int unsigned PairW = InW + 1;
  localparam int unsigned ProductW = PairW + CoefW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned AccW = SumW + 4;
  localparam int unsigned LowW = AccW / 2;
  localparam int unsigned HighW = AccW - LowW;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam logic [LowW-1:0] Half = LowW'(1) << (Shift - 1);

  // coefficient tables padded to the tap index range
  localparam int unsigned TableSize = 1 << TapW;
  localparam logic [TableSize-1:0][CoefW-1:0] LongTable = {
    {((TableSize - LongTaps) * CoefW) {1'b0}}, LongCoef
  };
  localparam logic [TableSize-1:0][CoefW-1:0] ShortTable = {
    {((TableSize - ShortTaps) * CoefW) {1'b0}}, ShortCoef
  };

  typedef struct packed {
    logic ctx;
    logic first;
    logic short_seq;
    logic [GroupW-1:0] group;
    logic [FillW-1:0] fill;
  } job_t;

  typedef struct packed {
    logic signed [InW-1:0] q;
    logic signed [InW-1:0] i;
  } sample_t;

  // one iteration on its way through the read pipeline
  typedef struct packed {
    logic valid;
    logic first_iter;
    logic last_iter;
    logic lane;
    logic ctx;
    logic run_first;
    logic short_seq;
    logic [FillW-1:0] fill;
    logic [Slots-1:0] use_forward;
    logic [Slots-1:0] use_mirror;
    logic [Slots-1:0][TapW-1:0] tap;
    logic [Slots-1:0][TapW-1:0] mirror_tap;
  } iter_t;

  // the same once its taps are checked against the run's fill
  typedef struct packed {
    logic valid;
    logic first_iter;
    logic last_iter;
    logic lane;
    logic ctx;
    logic run_first;
    logic short_seq;
    logic [Slots-1:0] use_forward;
    logic [Slots-1:0] use_mirror;
    logic [Slots-1:0][TapW-1:0] tap;
  } read_t;

  // what the multiply and accumulate stages need of it
  typedef struct packed {
    logic valid;
    logic first_iter;
    logic last_iter;
    logic lane;
    logic ctx;
    logic run_first;
  } tail_t;

  // input side of each lane: phase, group, fill and staging per context
  // Word g holds samples R*g, R*g - 1 and R*g - 2 in slots 0, 1 and 2. Phase p goes to slot
  // R - p, so a group is complete when its phase 0 sample arrives. With R = 2 slot 2 repeats
  // slot 0 of the group before, which lets the short filter fold its taps like the long one.
  logic [Lanes-1:0] short_now;
  logic [Lanes-1:0][1:0] phase_now;
  logic [Lanes-1:0][GroupW-1:0] group_now;
  logic [Lanes-1:0][FillW-1:0] fill_now;
  logic [Lanes-1:0] word_write;
  sample_t [Lanes-1:0][Slots-1:0] word_in;
  job_t [Lanes-1:0] job_in;

  for (genvar l = 0; l < Lanes; l++) begin : g_input
    logic [1:0] next_phase_q[Contexts];
    logic [GroupW-1:0] next_group_q[Contexts];
    logic [FillW-1:0] fill_q[Contexts];
    logic [Contexts-1:0] short_q;
    sample_t stage_q[Contexts][1:Slots-1];
    logic [1:0] last_phase;
    logic stage_slot;
    sample_t in_sample;

    assign short_now[l] = in_first[l] ? in_short[l] : short_q[in_ctx[l]];
    assign phase_now[l] = in_first[l] ? 2'd0 : next_phase_q[in_ctx[l]];
    // a new run starts on a fresh group so that jobs of the old run keep their samples
    assign group_now[l] = in_first[l] ? next_group_q[in_ctx[l]] + 1'b1 : next_group_q[in_ctx[l]];
    assign last_phase = short_now[l] ? 2'd1 : 2'd2;
    assign fill_now[l] = in_first[l] ? FillW'(1) :
        (&fill_q[in_ctx[l]]) ? fill_q[in_ctx[l]] : fill_q[in_ctx[l]] + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int c = 0; c < Contexts; c++) begin
          next_phase_q[c] <= '0;
          next_group_q[c] <= '0;
          fill_q[c] <= '0;
        end
        short_q <= '0;
      end else if (in_valid[l]) begin
        next_phase_q[in_ctx[l]] <= (phase_now[l] == last_phase) ? 2'd0 : phase_now[l] + 1'b1;
        next_group_q[in_ctx[l]] <= (phase_now[l] == last_phase) ? group_now[l] + 1'b1 :
            group_now[l];
        fill_q[in_ctx[l]] <= fill_now[l];
        short_q[in_ctx[l]] <= short_now[l];
      end
    end

    // staging of the older samples of a group
    assign in_sample  = '{i: in_i[l], q: in_q[l]};
    assign stage_slot = short_now[l] || (phase_now[l] == 2'd2);

    always_ff @(posedge clk) begin
      if (in_valid[l]) begin
        if (phase_now[l] != 2'd0) begin
          if (stage_slot) begin
            stage_q[in_ctx[l]][1] <= in_sample;
          end else begin
            stage_q[in_ctx[l]][2] <= in_sample;
          end
        end else if (short_now[l]) begin
          stage_q[in_ctx[l]][2] <= in_sample;
        end
      end
    end

    assign word_in[l] = {stage_q[in_ctx[l]][2], stage_q[in_ctx[l]][1], in_sample};
    assign word_write[l] = in_valid[l] && (phase_now[l] == 2'd0);
    assign job_in[l] = '{
            ctx: in_ctx[l],
            first: in_first[l],
            short_seq: short_now[l],
            group: group_now[l],
            fill: fill_now[l]
        };
  end

  // job queues, one per lane
  job_t [Lanes-1:0] job_head;
  logic [Lanes-1:0] job_pop;
  logic [Lanes-1:0] job_empty;
  logic [Lanes-1:0] unused_job_full;

  for (genvar l = 0; l < Lanes; l++) begin : g_jobs
    ykp_fe_fifo #(
        .Width($bits(job_t)),
        .Depth(QueueDepth)
    ) u_jobs (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .push     (word_write[l]),
        .push_data(job_in[l]),
        .pop      (job_pop[l]),
        .pop_data (job_head[l]),
        .empty    (job_empty[l]),
        .full     (unused_job_full[l])
    );
  end

  // engine: one iteration per cycle, a forward and a mirror group per iteration
  // Port b of a lane's history also takes that lane's group writes. A write wins and the
  // engine waits a cycle when it is working on the same lane.
  logic active_q;
  logic lane_q;
  job_t job_q;
  logic [IterW-1:0] iter_q;
  logic turn_q;
  logic last_iter;
  logic blocked;
  logic advance;
  logic take;
  logic take_lane;

  assign last_iter = job_q.short_seq ? (iter_q == IterW'(ShortIters - 1)) :
      (iter_q == IterW'(LongIters - 1));
  assign blocked = word_write[lane_q];
  assign advance = active_q && !blocked;
  assign take = (|(~job_empty)) && (!active_q || (advance && last_iter));
  assign take_lane = !job_empty[1] && (turn_q || job_empty[0]);
  assign job_pop = take ? (take_lane ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      lane_q <= 1'b0;
      job_q <= '0;
      iter_q <= '0;
      turn_q <= 1'b0;
    end else begin
      if (take) begin
        active_q <= 1'b1;
        lane_q   <= take_lane;
        job_q    <= job_head[take_lane];
        iter_q   <= '0;
        turn_q   <= !take_lane;
      end else if (advance) begin
        active_q <= !last_iter;
        iter_q   <= iter_q + 1'b1;
      end
    end
  end

  // taps of one iteration; forward slot s pairs with mirror slot 2 - s
  function automatic iter_t make_iter(input logic valid, input logic lane, input logic ctx,
                                      input logic run_first, input logic short_seq,
                                      input logic [FillW-1:0] fill, input logic [IterW-1:0] iter);
    iter_t result;
    logic [TapW-1:0] tap;
    logic [TapW-1:0] mirror_tap;
    result.valid = valid;
    result.first_iter = (iter == '0);
    result.last_iter = short_seq ? (iter == IterW'(ShortIters - 1)) :
        (iter == IterW'(LongIters - 1));
    result.lane = lane;
    result.ctx = ctx;
    result.run_first = run_first;
    result.short_seq = short_seq;
    result.fill = fill;
    for (int s = 0; s < Slots; s++) begin
      if (short_seq) begin
        tap = TapW'({iter, 1'b0}) + TapW'(s);
        mirror_tap = TapW'(ShortTaps - 1) - tap;
        result.use_forward[s] = (s < 2) && (tap <= mirror_tap);
      end else begin
        tap = TapW'({iter, 1'b0}) + TapW'(iter) + TapW'(s);
        mirror_tap = TapW'(LongTaps - 1) - tap;
        result.use_forward[s] = (tap <= mirror_tap);
      end
      result.use_mirror[s] = result.use_forward[s] && (tap < mirror_tap);
      result.tap[s] = tap;
      result.mirror_tap[s] = mirror_tap;
    end
    return result;
  endfunction

  logic [GroupW-1:0] forward_group;
  logic [GroupW-1:0] mirror_group;

  assign forward_group = job_q.group - GroupW'(iter_q);
  assign mirror_group = job_q.group - (job_q.short_seq ? GroupW'(ShortMirror) :
      GroupW'(LongMirror)) + GroupW'(iter_q);

  // group histories
  sample_t [Lanes-1:0][Slots-1:0] forward_word;
  sample_t [Lanes-1:0][Slots-1:0] mirror_word;

  for (genvar l = 0; l < Lanes; l++) begin : g_history
    logic engine_here;

    assign engine_here = advance && (lane_q == 1'(l));

    ykp_ram_dp #(
        .Depth(Entries),
        .Width(WordW)
    ) u_history (
        .clk    (clk),
        .a_en   (engine_here),
        .a_addr ({job_q.ctx, forward_group}),
        .a_data (forward_word[l]),
        .b_en   (word_write[l] || engine_here),
        .b_we   (word_write[l]),
        .b_addr (word_write[l] ? {in_ctx[l], group_now[l]} : {job_q.ctx, mirror_group}),
        .b_wdata(word_in[l]),
        .b_data (mirror_word[l])
    );
  end

  // read pipeline; the run's fill masks taps before its first sample
  iter_t read1_q;
  logic [Slots-1:0] fill_ok;
  logic [Slots-1:0] mirror_fill_ok;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      fill_ok[s] = (read1_q.tap[s] < read1_q.fill);
      mirror_fill_ok[s] = (read1_q.mirror_tap[s] < read1_q.fill);
    end
  end

  read_t read2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_q <= '0;
      read2_q <= '0;
    end else begin
      read1_q <= make_iter(
          advance, lane_q, job_q.ctx, job_q.first, job_q.short_seq, job_q.fill, iter_q
      );
      read2_q <= '{
          valid: read1_q.valid,
          first_iter: read1_q.first_iter,
          last_iter: read1_q.last_iter,
          lane: read1_q.lane,
          ctx: read1_q.ctx,
          run_first: read1_q.run_first,
          short_seq: read1_q.short_seq,
          use_forward: read1_q.use_forward & fill_ok,
          use_mirror: read1_q.use_mirror & mirror_fill_ok,
          tap: read1_q.tap
      };
    end
  end

  // operands: symmetric pair sums and their coefficients
  tail_t op_side_q;
  sample_t [Slots-1:0] forward;
  sample_t [Slots-1:0] mirror;
  logic signed [PairW-1:0] op_i_q[Slots];
  logic signed [PairW-1:0] op_q_q[Slots];
  logic signed [CoefW-1:0] op_coef_q[Slots];

  assign forward = forward_word[read2_q.lane];
  assign mirror  = mirror_word[read2_q.lane];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_side_q <= '0;
    end else begin
      op_side_q <= '{
          valid: read2_q.valid,
          first_iter: read2_q.first_iter,
          last_iter: read2_q.last_iter,
          lane: read2_q.lane,
          ctx: read2_q.ctx,
          run_first: read2_q.run_first
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      op_i_q[s] <= (read2_q.use_forward[s] ? PairW'(forward[s].i) : '0) +
          (read2_q.use_mirror[s] ? PairW'(mirror[Slots-1-s].i) : '0);
      op_q_q[s] <= (read2_q.use_forward[s] ? PairW'(forward[s].q) : '0) +
          (read2_q.use_mirror[s] ? PairW'(mirror[Slots-1-s].q) : '0);
      if (read2_q.use_forward[s]) begin
        op_coef_q[s] <= read2_q.short_seq ? ShortTable[read2_q.tap[s]] : LongTable[read2_q.tap[s]];
      end else begin
        op_coef_q[s] <= '0;
      end
    end
  end

  // products, three register stages
  logic signed [ProductW-1:0] prod_i[Slots];
  logic signed [ProductW-1:0] prod_q[Slots];

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    ykp_fe_mult #(
        .AW    (PairW),
        .BW    (CoefW),
        .Stages(3)
    ) u_mult_i (
        .clk    (clk),
        .a      (op_i_q[s]),
        .b      (op_coef_q[s]),
        .product(prod_i[s])
    );

    ykp_fe_mult #(
        .AW    (PairW),
        .BW    (CoefW),
        .Stages(3)
    ) u_mult_q (
        .clk    (clk),
        .a      (op_q_q[s]),
        .b      (op_coef_q[s]),
        .product(prod_q[s])
    );
  end

  tail_t partial_side_q;
  tail_t half_side_q;
  tail_t prod_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_side_q <= '0;
      half_side_q <= '0;
      prod_side_q <= '0;
    end else begin
      partial_side_q <= op_side_q;
      half_side_q <= partial_side_q;
      prod_side_q <= half_side_q;
    end
  end

  // group sum in two halves
  localparam int unsigned LowSumW = LowW + 2;
  localparam int unsigned ProductHighW = ProductW - LowW;

  tail_t sum_side_q;
  logic [LowSumW-1:0] sum_i_low_q;
  logic [LowSumW-1:0] sum_q_low_q;
  logic [HighW-1:0] sum_i_high_q;
  logic [HighW-1:0] sum_q_high_q;

  function automatic logic [LowSumW-1:0] low_sum(
      input logic [LowW-1:0] p0, input logic [LowW-1:0] p1, input logic [LowW-1:0] p2);
    return LowSumW'(p0) + LowSumW'(p1) + LowSumW'(p2);
  endfunction

  function automatic logic [HighW-1:0] high_sum(input logic signed [ProductHighW-1:0] p0,
                                                input logic signed [ProductHighW-1:0] p1,
                                                input logic signed [ProductHighW-1:0] p2);
    return HighW'(p0) + HighW'(p1) + HighW'(p2);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_side_q <= '0;
    end else begin
      sum_side_q <= prod_side_q;
    end
  end

  always_ff @(posedge clk) begin
    sum_i_low_q <= low_sum(prod_i[0][LowW-1:0], prod_i[1][LowW-1:0], prod_i[2][LowW-1:0]);
    sum_q_low_q <= low_sum(prod_q[0][LowW-1:0], prod_q[1][LowW-1:0], prod_q[2][LowW-1:0]);
    sum_i_high_q <= high_sum(
        prod_i[0][ProductW-1:LowW], prod_i[1][ProductW-1:LowW], prod_i[2][ProductW-1:LowW]
    );
    sum_q_high_q <= high_sum(
        prod_q[0][ProductW-1:LowW], prod_q[1][ProductW-1:LowW], prod_q[2][ProductW-1:LowW]
    );
  end

  // accumulate in two halves; the carry of the low half enters the high half one group
  // later, and the last carry is added on the way out
  localparam int unsigned CarryW = 2;

  logic [LowW-1:0] acc_i_low_q;
  logic [LowW-1:0] acc_q_low_q;
  logic [HighW-1:0] acc_i_high_q;
  logic [HighW-1:0] acc_q_high_q;
  logic [CarryW-1:0] carry_i_q;
  logic [CarryW-1:0] carry_q_q;
  logic acc_valid_q;
  logic acc_lane_q;
  logic acc_ctx_q;
  logic acc_first_q;
  logic [LowW-1:0] base_i_low;
  logic [LowW-1:0] base_q_low;
  logic [HighW-1:0] base_i_high;
  logic [HighW-1:0] base_q_high;
  logic [CarryW-1:0] base_i_carry;
  logic [CarryW-1:0] base_q_carry;

  assign base_i_low   = sum_side_q.first_iter ? Half : acc_i_low_q;
  assign base_q_low   = sum_side_q.first_iter ? Half : acc_q_low_q;
  assign base_i_high  = sum_side_q.first_iter ? '0 : acc_i_high_q;
  assign base_q_high  = sum_side_q.first_iter ? '0 : acc_q_high_q;
  assign base_i_carry = sum_side_q.first_iter ? '0 : carry_i_q;
  assign base_q_carry = sum_side_q.first_iter ? '0 : carry_q_q;

  always_ff @(posedge clk) begin
    if (sum_side_q.valid) begin
      {carry_i_q, acc_i_low_q} <= (LowW + CarryW)'(base_i_low) + (LowW + CarryW)'(sum_i_low_q);
      {carry_q_q, acc_q_low_q} <= (LowW + CarryW)'(base_q_low) + (LowW + CarryW)'(sum_q_low_q);
      acc_i_high_q <= base_i_high + sum_i_high_q + HighW'(base_i_carry);
      acc_q_high_q <= base_q_high + sum_q_high_q + HighW'(base_q_carry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= sum_side_q.valid && sum_side_q.last_iter;
    end
  end

  always_ff @(posedge clk) begin
    acc_lane_q  <= sum_side_q.lane;
    acc_ctx_q   <= sum_side_q.ctx;
    acc_first_q <= sum_side_q.run_first;
  end

  // carry, shift and saturate
  function automatic logic signed [OutW-1:0] saturate(input logic [ShiftedW-1:0] shifted);
    if (shifted[ShiftedW-1:OutW-1] != {(ShiftedW - OutW + 1) {shifted[ShiftedW-1]}}) begin
      return {shifted[ShiftedW-1], {(OutW - 1) {!shifted[ShiftedW-1]}}};
    end
    return shifted[OutW-1:0];
  endfunction

  logic [AccW-1:0] total_i;
  logic [AccW-1:0] total_q;

  assign total_i = {acc_i_high_q + HighW'(carry_i_q), acc_i_low_q};
  assign total_q = {acc_q_high_q + HighW'(carry_q_q), acc_q_low_q};

  // bits below the output precision are dropped
  logic unused_fraction;
  assign unused_fraction = ^{total_i[Shift-1:0], total_q[Shift-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else begin
      out_valid <= acc_valid_q ? (acc_lane_q ? 2'b10 : 2'b01) : 2'b00;
    end
  end

  always_ff @(posedge clk) begin
    out_ctx   <= acc_ctx_q;
    out_first <= acc_first_q;
    out_i     <= saturate(total_i[AccW-1:Shift]);
    out_q     <= saturate(total_q[AccW-1:Shift]);
  end

endmodule
