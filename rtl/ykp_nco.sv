module ykp_nco
  import ykp_pkg::*;
  import ykp_fe_coef_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic               in_ctx,
    input  logic               in_first,
    input  logic               in_short,
    input  logic  [PhaseW-1:0] in_freq,
    input  cplx_t              in_data,
    output logic               out_valid,
    output logic               out_ctx,
    output logic               out_first,
    output logic               out_short,
    output cplx_t              out_data
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned IndexW = $clog2(SineEntries);
  localparam int unsigned TurnW = IndexW + 2;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned Shift = SampleW - 1;
  localparam int unsigned Stages = 7;

  typedef struct packed {
    logic ctx;
    logic first;
    logic short_seq;
  } side_t;

  logic [Stages-1:0] valid_q;
  side_t side_q[Stages];

  // phase accumulators in two halves: the carry of the low half enters the high
  // half with the next sample, so no adder in the loop is wider than 16 bits
  localparam int unsigned PhaseHalfW = PhaseW / 2;

  logic [PhaseHalfW-1:0] acc_low_q [Contexts];
  logic [PhaseHalfW-1:0] acc_high_q[Contexts];
  logic [  Contexts-1:0] carry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
      for (int c = 0; c < Contexts; c++) begin
        acc_low_q[c]  <= '0;
        acc_high_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (in_valid && (in_ctx == 1'(c))) begin
          if (in_first) begin
            acc_low_q[c] <= in_freq[PhaseHalfW-1:0];
            acc_high_q[c] <= in_freq[PhaseW-1:PhaseHalfW];
            carry_q[c] <= 1'b0;
          end else begin
            {carry_q[c], acc_low_q[c]} <= {1'b0, acc_low_q[c]} + {1'b0, in_freq[PhaseHalfW-1:0]};
            acc_high_q[c] <= acc_high_q[c] + in_freq[PhaseW-1:PhaseHalfW] + PhaseHalfW'(carry_q[c]);
          end
        end
      end
    end
  end

  // valid and side pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= '{ctx: in_ctx, first: in_first, short_seq: in_short};
    for (int s = 1; s < Stages; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  // stage 1: turn index from the high half and its pending carry
  logic [PhaseHalfW-1:0] high_sum;
  logic [TurnW-1:0] turn_q;
  cplx_t data1_q;

  assign high_sum = in_first ? '0 : acc_high_q[in_ctx] + PhaseHalfW'(carry_q[in_ctx]);

  always_ff @(posedge clk) begin
    turn_q  <= high_sum[PhaseHalfW-1-:TurnW];
    data1_q <= in_data;
  end

  logic unused_phase_low;
  assign unused_phase_low = ^high_sum[PhaseHalfW-TurnW-1:0];

  // stage 2: table lookup
  logic [SampleW-1:0] sine_q;
  logic [SampleW-1:0] cosine_q;
  logic [1:0] quadrant_q;
  cplx_t data2_q;
  logic [IndexW-1:0] index;

  assign index = turn_q[IndexW-1:0];

  always_ff @(posedge clk) begin
    sine_q <= SineQuarter[index];
    cosine_q <= SineQuarter[~index];
    quadrant_q <= turn_q[TurnW-1-:2];
    data2_q <= data1_q;
  end

  // stage 3: quadrant folding, operand registers
  logic signed [SampleW-1:0] cos_q;
  logic signed [SampleW-1:0] sin_q;
  cplx_t data3_q;

  always_ff @(posedge clk) begin
    unique case (quadrant_q)
      2'd0: begin
        sin_q <= sine_q;
        cos_q <= cosine_q;
      end
      2'd1: begin
        sin_q <= cosine_q;
        cos_q <= -sine_q;
      end
      2'd2: begin
        sin_q <= -sine_q;
        cos_q <= -cosine_q;
      end
      default: begin
        sin_q <= -cosine_q;
        cos_q <= sine_q;
      end
    endcase
    data3_q <= data2_q;
  end

  // stages 4 and 5: products
  logic signed [ProductW-1:0] i_cos;
  logic signed [ProductW-1:0] q_sin;
  logic signed [ProductW-1:0] i_sin;
  logic signed [ProductW-1:0] q_cos;

  ykp_fe_mult #(
      .AW(SampleW),
      .BW(SampleW)
  ) u_i_cos (
      .clk    (clk),
      .a      (data3_q.i),
      .b      (cos_q),
      .product(i_cos)
  );

  ykp_fe_mult #(
      .AW(SampleW),
      .BW(SampleW)
  ) u_q_sin (
      .clk    (clk),
      .a      (data3_q.q),
      .b      (sin_q),
      .product(q_sin)
  );

  ykp_fe_mult #(
      .AW(SampleW),
      .BW(SampleW)
  ) u_i_sin (
      .clk    (clk),
      .a      (data3_q.i),
      .b      (sin_q),
      .product(i_sin)
  );

  ykp_fe_mult #(
      .AW(SampleW),
      .BW(SampleW)
  ) u_q_cos (
      .clk    (clk),
      .a      (data3_q.q),
      .b      (cos_q),
      .product(q_cos)
  );

  // stage 6: sums with the rounding half
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (Shift - 1);
  localparam int unsigned ShiftedW = SumW - Shift;
  logic signed [SumW-1:0] sum_i;
  logic signed [SumW-1:0] sum_q;
  logic [ShiftedW-1:0] sum_i_q;
  logic [ShiftedW-1:0] sum_q_q;

  assign sum_i = SumW'(i_cos) - SumW'(q_sin) + Half;
  assign sum_q = SumW'(i_sin) + SumW'(q_cos) + Half;

  logic unused_fraction;
  assign unused_fraction = ^{sum_i[Shift-1:0], sum_q[Shift-1:0]};

  always_ff @(posedge clk) begin
    sum_i_q <= sum_i[SumW-1:Shift];
    sum_q_q <= sum_q[SumW-1:Shift];
  end

  // stage 7: shift and saturate
  function automatic logic signed [SampleW-1:0] saturate(input logic [ShiftedW-1:0] shifted);
    if (shifted[ShiftedW-1:SampleW-1] != {(ShiftedW - SampleW + 1) {shifted[ShiftedW-1]}}) begin
      return {shifted[ShiftedW-1], {(SampleW - 1) {!shifted[ShiftedW-1]}}};
    end
    return shifted[SampleW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    out_data.i <= saturate(sum_i_q);
    out_data.q <= saturate(sum_q_q);
  end

  assign out_valid = valid_q[Stages-1];
  assign out_ctx   = side_q[Stages-1].ctx;
  assign out_first = side_q[Stages-1].first;
  assign out_short = side_q[Stages-1].short_seq;

endmodule
