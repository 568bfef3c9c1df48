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
  localparam int unsigned Units = 3;
  localparam int unsigned GroupW = 5;
  localparam int unsigned AddrW = GroupW + 1;
  localparam int unsigned Entries = 1 << AddrW;
  localparam int unsigned FillW = 6;
  localparam int unsigned TapW = 6;
  localparam int unsigned IterW = 5;
  localparam int unsigned LongIters = (LongTaps + 2) / 3;
  localparam int unsigned ShortIters = (ShortTaps + 1) / 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned ProductW = InW + CoefW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned AccW = SumW + 4;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (Shift - 1);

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
  logic [1:0] bank_now;

  assign short_now = in_first ? in_short : short_q[in_ctx];
  assign phase_now = in_first ? 2'd0 : next_phase_q[in_ctx];
  // a new run starts on a fresh group so that jobs of the old run keep their samples
  assign group_now = in_first ? next_group_q[in_ctx] + 1'b1 : next_group_q[in_ctx];
  assign last_phase = short_now ? 2'd1 : 2'd2;
  assign fill_now = in_first ? FillW'(1) :
      (&fill_q[in_ctx]) ? fill_q[in_ctx] : fill_q[in_ctx] + 1'b1;

  // phase p is stored in bank (ratio - p) mod ratio, so multiplier unit u reads bank u
  always_comb begin
    if (phase_now == 2'd0) begin
      bank_now = 2'd0;
    end else if (short_now) begin
      bank_now = 2'd1;
    end else begin
      bank_now = 2'd3 - phase_now;
    end
  end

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

  logic signed [InW-1:0] bank_i_q[Units][Entries];
  logic signed [InW-1:0] bank_q_q[Units][Entries];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bank_i_q[bank_now][{in_ctx, group_now}] <= in_i;
      bank_q_q[bank_now][{in_ctx, group_now}] <= in_q;
    end
  end

  // job queue
  job_t job_in;
  job_t job_head;
  logic job_push;
  logic job_pop;
  logic job_empty;
  logic unused_job_full;

  assign job_push = in_valid && (phase_now == 2'd0);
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

  // issue: one group of three taps per cycle
  logic active_q;
  job_t job_q;
  logic [IterW-1:0] iter_q;
  logic last_iter;

  assign last_iter = job_q.short_seq ? (iter_q == IterW'(ShortIters - 1)) :
      (iter_q == IterW'(LongIters - 1));
  assign job_pop = !job_empty && (!active_q || last_iter);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      iter_q <= '0;
      job_q <= '0;
    end else if (job_pop) begin
      active_q <= 1'b1;
      iter_q <= '0;
      job_q <= job_head;
    end else if (active_q) begin
      active_q <= !last_iter;
      iter_q   <= iter_q + 1'b1;
    end
  end

  logic [TapW-1:0] tap[Units];
  logic [Units-1:0] tap_used;
  logic [GroupW-1:0] read_group[Units];

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      if (job_q.short_seq) begin
        tap[u] = TapW'({iter_q, 1'b0}) + TapW'(u);
        tap_used[u] = (u < 2) && (tap[u] < TapW'(ShortTaps));
      end else begin
        tap[u] = TapW'({iter_q, 1'b0}) + TapW'(iter_q) + TapW'(u);
        tap_used[u] = (tap[u] < TapW'(LongTaps));
      end
      tap_used[u]   = tap_used[u] && (tap[u] < job_q.fill) && active_q;
      read_group[u] = job_q.group - GroupW'(iter_q) - ((u == 0) ? GroupW'(0) : GroupW'(1));
    end
  end

  // operand registers
  logic [3:0] valid_q;
  logic [2:0] first_tap_q;
  logic [3:0] last_tap_q;
  logic ctx_q[4];
  logic first_q[4];
  logic signed [InW-1:0] op_i_q[Units];
  logic signed [InW-1:0] op_q_q[Units];
  logic signed [CoefW-1:0] op_coef_q[Units];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], active_q};
    end
  end

  always_ff @(posedge clk) begin
    first_tap_q <= {first_tap_q[1:0], iter_q == '0};
    last_tap_q <= {last_tap_q[2:0], last_iter};
    ctx_q[0] <= job_q.ctx;
    first_q[0] <= job_q.first;
    for (int s = 1; s < 4; s++) begin
      ctx_q[s]   <= ctx_q[s-1];
      first_q[s] <= first_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < Units; u++) begin
      if (tap_used[u]) begin
        op_i_q[u] <= bank_i_q[u][{job_q.ctx, read_group[u]}];
        op_q_q[u] <= bank_q_q[u][{job_q.ctx, read_group[u]}];
        op_coef_q[u] <= job_q.short_seq ? ShortTable[tap[u]] : LongTable[tap[u]];
      end else begin
        op_i_q[u] <= '0;
        op_q_q[u] <= '0;
        op_coef_q[u] <= '0;
      end
    end
  end

  // products
  logic signed [ProductW-1:0] prod_i_q[Units];
  logic signed [ProductW-1:0] prod_q_q[Units];

  always_ff @(posedge clk) begin
    for (int u = 0; u < Units; u++) begin
      prod_i_q[u] <= op_i_q[u] * op_coef_q[u];
      prod_q_q[u] <= op_q_q[u] * op_coef_q[u];
    end
  end

  // group sum
  logic signed [SumW-1:0] sum_i_q;
  logic signed [SumW-1:0] sum_q_q;

  always_ff @(posedge clk) begin
    sum_i_q <= SumW'(prod_i_q[0]) + SumW'(prod_i_q[1]) + SumW'(prod_i_q[2]);
    sum_q_q <= SumW'(prod_q_q[0]) + SumW'(prod_q_q[1]) + SumW'(prod_q_q[2]);
  end

  // accumulate; the rounding half enters with the first group so that the
  // first-tap select acts after the adder, off the carry path
  logic signed [AccW-1:0] acc_i_q;
  logic signed [AccW-1:0] acc_q_q;
  logic signed [AccW-1:0] acc_i_sum;
  logic signed [AccW-1:0] acc_q_sum;

  assign acc_i_sum = acc_i_q + AccW'(sum_i_q);
  assign acc_q_sum = acc_q_q + AccW'(sum_q_q);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      acc_i_q <= first_tap_q[2] ? AccW'(sum_i_q) + Half : acc_i_sum;
      acc_q_q <= first_tap_q[2] ? AccW'(sum_q_q) + Half : acc_q_sum;
    end
  end

  // shift and saturate
  function automatic logic signed [OutW-1:0] saturate(input logic [ShiftedW-1:0] shifted);
    if (shifted[ShiftedW-1:OutW-1] != {(ShiftedW - OutW + 1) {shifted[ShiftedW-1]}}) begin
      return {shifted[ShiftedW-1], {(OutW - 1) {!shifted[ShiftedW-1]}}};
    end
    return shifted[OutW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[3] && last_tap_q[3];
    end
  end

  always_ff @(posedge clk) begin
    out_ctx   <= ctx_q[3];
    out_first <= first_q[3];
    out_i     <= saturate(acc_i_q[AccW-1:Shift]);
    out_q     <= saturate(acc_q_q[AccW-1:Shift]);
  end

endmodule
