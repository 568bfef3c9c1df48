module ykp_decim_final
  import ykp_fe_coef_pkg::*;
#(
    parameter int unsigned InW   = 18,
    parameter int unsigned OutW  = 16,
    parameter int unsigned Shift = 19
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic                   in_ctx,
    input  logic                   in_first,
    input  logic                   in_short,
    input  logic signed [ InW-1:0] in_i,
    input  logic signed [ InW-1:0] in_q,
    output logic                   out_valid,
    output logic                   out_ctx,
    output logic                   out_first,
    output logic signed [OutW-1:0] out_i,
    output logic signed [OutW-1:0] out_q
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned Slots = 3;
  localparam int unsigned GroupW = 5;
  localparam int unsigned AddrW = GroupW + 1;
  localparam int unsigned Entries = 1 << AddrW;
  localparam int unsigned FillW = 6;
  localparam int unsigned TapW = 6;
  localparam int unsigned IterW = 5;
  localparam int unsigned LongIters = (LongTaps + 2) / 3;
  localparam int unsigned ShortIters = (ShortTaps + 1) / 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SampleBits = 2 * InW;
  localparam int unsigned WordW = Slots * SampleBits;
  localparam int unsigned ProductW = InW + CoefW;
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

  // one iteration on its way through the read and multiply pipeline
  typedef struct packed {
    logic valid;
    logic bypass;
    logic first_iter;
    logic last_iter;
    logic ctx;
    logic run_first;
    logic short_seq;
    logic [FillW-1:0] fill;
    logic [Slots-1:0] used;
    logic [Slots-1:0][TapW-1:0] tap;
  } iter_t;

  // what the multiply and accumulate stages need of it
  typedef struct packed {
    logic valid;
    logic first_iter;
    logic last_iter;
    logic ctx;
    logic run_first;
  } tail_t;

  // input side: phase, group and fill per context
  logic [1:0] next_phase_q[Contexts];
  logic [GroupW-1:0] next_group_q[Contexts];
  logic [FillW-1:0] fill_q[Contexts];
  logic [Contexts-1:0] short_q;

  logic short_now;
  logic [1:0] phase_now;
  logic [1:0] last_phase;
  logic [GroupW-1:0] group_now;
  logic [FillW-1:0] fill_now;

  assign short_now = in_first ? in_short : short_q[in_ctx];
  assign phase_now = in_first ? 2'd0 : next_phase_q[in_ctx];
  // a new run starts on a fresh group so that jobs of the old run keep their samples
  assign group_now = in_first ? next_group_q[in_ctx] + 1'b1 : next_group_q[in_ctx];
  assign last_phase = short_now ? 2'd1 : 2'd2;
  assign fill_now = in_first ? FillW'(1) :
      (&fill_q[in_ctx]) ? fill_q[in_ctx] : fill_q[in_ctx] + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        next_phase_q[c] <= '0;
        next_group_q[c] <= '0;
        fill_q[c] <= '0;
      end
      short_q <= '0;
    end else if (in_valid) begin
      next_phase_q[in_ctx] <= (phase_now == last_phase) ? 2'd0 : phase_now + 1'b1;
      next_group_q[in_ctx] <= (phase_now == last_phase) ? group_now + 1'b1 : group_now;
      fill_q[in_ctx] <= fill_now;
      short_q[in_ctx] <= short_now;
    end
  end

  // staging of the older samples of a group
  // word g holds samples R*g, R*g - 1 and R*g - 2 in slots 0, 1 and 2; phase p goes to
  // slot R - p, so a group is complete when its phase 0 sample arrives
  sample_t in_sample;
  sample_t stage_q[Contexts][1:Slots-1];
  sample_t [Slots-1:0] word_in;
  logic stage_slot;

  assign in_sample  = '{i: in_i, q: in_q};
  assign stage_slot = short_now || (phase_now == 2'd2);

  always_ff @(posedge clk) begin
    if (in_valid && (phase_now != 2'd0)) begin
      if (stage_slot) begin
        stage_q[in_ctx][1] <= in_sample;
      end else begin
        stage_q[in_ctx][2] <= in_sample;
      end
    end
  end

  assign word_in = {stage_q[in_ctx][2], stage_q[in_ctx][1], in_sample};

  // history of complete groups
  logic word_write;
  logic read_en;
  logic [AddrW-1:0] read_addr;
  sample_t [Slots-1:0] word_read;

  assign word_write = in_valid && (phase_now == 2'd0);

  ykp_ram_2p #(
      .Depth(Entries),
      .Width(WordW)
  ) u_history (
      .clk    (clk),
      .wr_en  (word_write),
      .wr_addr({in_ctx, group_now}),
      .wr_data(word_in),
      .rd_en  (read_en),
      .rd_addr(read_addr),
      .rd_data(word_read)
  );

  // job queue
  job_t job_in;
  job_t job_head;
  logic job_push;
  logic job_pop;
  logic job_empty;
  logic unused_job_full;
  logic bypass;

  assign job_in = '{
          ctx: in_ctx,
          first: in_first,
          short_seq: short_now,
          group: group_now,
          fill: fill_now
      };

  ykp_fe_fifo #(
      .Width($bits(job_t)),
      .Depth(QueueDepth)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(job_push),
      .push_data(job_in),
      .pop(job_pop),
      .pop_data(job_head),
      .empty(job_empty),
      .full(unused_job_full)
  );

  // issue: one group per cycle
  // A job that finds the engine and its read pipeline idle takes its newest group straight
  // from the input and staging registers, so the read latency of the history is hidden.
  logic active_q;
  logic issued_q;
  job_t job_q;
  logic [IterW-1:0] iter_q;
  logic last_iter;
  job_t issue_job;
  logic [IterW-1:0] issue_iter;
  logic issue;

  assign bypass = word_write && job_empty && !active_q && !issued_q;
  assign job_push = word_write && !bypass;
  assign last_iter = job_q.short_seq ? (iter_q == IterW'(ShortIters - 1)) :
      (iter_q == IterW'(LongIters - 1));
  assign job_pop = !job_empty && (!active_q || last_iter);

  assign issue_job = bypass ? job_in : job_q;
  assign issue_iter = bypass ? IterW'(1) : iter_q;
  assign issue = bypass || active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      issued_q <= 1'b0;
      iter_q <= '0;
      job_q <= '0;
    end else begin
      issued_q <= issue;
      if (bypass) begin
        active_q <= 1'b1;
        iter_q   <= IterW'(2);
        job_q    <= job_in;
      end else if (job_pop) begin
        active_q <= 1'b1;
        iter_q   <= '0;
        job_q    <= job_head;
      end else if (active_q) begin
        active_q <= !last_iter;
        iter_q   <= iter_q + 1'b1;
      end
    end
  end

  // taps of one iteration; the check against the run's fill waits for the operand stage
  function automatic iter_t make_iter(input logic ctx, input logic run_first, input logic short_seq,
                                      input logic [FillW-1:0] fill, input logic [IterW-1:0] iter,
                                      input logic valid, input logic from_input);
    iter_t result;
    logic [TapW-1:0] tap;
    result.valid = valid;
    result.bypass = from_input;
    result.first_iter = (iter == '0);
    result.last_iter = short_seq ? (iter == IterW'(ShortIters - 1)) :
        (iter == IterW'(LongIters - 1));
    result.ctx = ctx;
    result.run_first = run_first;
    result.short_seq = short_seq;
    result.fill = fill;
    for (int s = 0; s < Slots; s++) begin
      if (short_seq) begin
        tap = TapW'({iter, 1'b0}) + TapW'(s);
        result.used[s] = (s < 2) && (tap < TapW'(ShortTaps));
      end else begin
        tap = TapW'({iter, 1'b0}) + TapW'(iter) + TapW'(s);
        result.used[s] = (tap < TapW'(LongTaps));
      end
      result.used[s] = result.used[s] && valid;
      result.tap[s]  = tap;
    end
    return result;
  endfunction

  assign read_en   = issue;
  assign read_addr = {issue_job.ctx, issue_job.group - GroupW'(issue_iter)};

  // read pipeline; the bypassed first group joins it where the read data of the
  // previous cycle's request would be, a slot left free by the bypass condition
  iter_t read1_q;
  iter_t read2_q;
  sample_t [Slots-1:0] bypass_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_q <= '0;
      read2_q <= '0;
    end else begin
      read1_q <= make_iter(
          issue_job.ctx,
          issue_job.first,
          issue_job.short_seq,
          issue_job.fill,
          issue_iter,
          issue,
          1'b0
      );
      read2_q <= bypass ? make_iter(
          in_ctx, in_first, short_now, fill_now, '0, 1'b1, 1'b1
      ) : read1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      bypass_word_q <= word_in;
    end
  end

  // operand registers
  tail_t op_side_q;
  sample_t [Slots-1:0] op_word;
  logic signed [InW-1:0] op_i_q[Slots];
  logic signed [InW-1:0] op_q_q[Slots];
  logic signed [CoefW-1:0] op_coef_q[Slots];

  assign op_word = read2_q.bypass ? bypass_word_q : word_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_side_q <= '0;
    end else begin
      op_side_q <= '{
          valid: read2_q.valid,
          first_iter: read2_q.first_iter,
          last_iter: read2_q.last_iter,
          ctx: read2_q.ctx,
          run_first: read2_q.run_first
      };
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (read2_q.used[s] && (read2_q.tap[s] < read2_q.fill)) begin
        op_i_q[s] <= op_word[s].i;
        op_q_q[s] <= op_word[s].q;
        op_coef_q[s] <= read2_q.short_seq ? ShortTable[read2_q.tap[s]] : LongTable[read2_q.tap[s]];
      end else begin
        op_i_q[s] <= '0;
        op_q_q[s] <= '0;
        op_coef_q[s] <= '0;
      end
    end
  end

  // products, two register stages
  logic signed [ProductW-1:0] prod_i[Slots];
  logic signed [ProductW-1:0] prod_q[Slots];

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    ykp_fe_mult #(
        .AW(InW),
        .BW(CoefW)
    ) u_mult_i (
        .clk    (clk),
        .a      (op_i_q[s]),
        .b      (op_coef_q[s]),
        .product(prod_i[s])
    );

    ykp_fe_mult #(
        .AW(InW),
        .BW(CoefW)
    ) u_mult_q (
        .clk    (clk),
        .a      (op_q_q[s]),
        .b      (op_coef_q[s]),
        .product(prod_q[s])
    );
  end

  tail_t partial_side_q;
  tail_t prod_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_side_q <= '0;
      prod_side_q <= '0;
    end else begin
      partial_side_q <= op_side_q;
      prod_side_q <= partial_side_q;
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
      out_valid <= 1'b0;
    end else begin
      out_valid <= acc_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_ctx   <= acc_ctx_q;
    out_first <= acc_first_q;
    out_i     <= saturate(total_i[AccW-1:Shift]);
    out_q     <= saturate(total_q[AccW-1:Shift]);
  end

endmodule
