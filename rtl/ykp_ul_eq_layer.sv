module ykp_ul_eq_layer
  import ykp_ul_pkg::*;
#(
    parameter int unsigned ScaleShiftW = 6,
    parameter int unsigned TrigW = 16
) (
    input  logic                          clk,
    input  sample_t     [NumAntennas-1:0] sample,
    input  weight_t     [NumAntennas-1:0] weight,
    input  logic        [ScaleShiftW-1:0] scale_shift,
    input  logic signed [      TrigW-1:0] cosine,
    input  logic signed [      TrigW-1:0] sine,
    output sample_t                       symbol
);

  localparam int unsigned ProductW = SampleW + WeightW;
  localparam int unsigned AccW = ProductW + 3;
  localparam int unsigned GuardW = 18;
  localparam int unsigned WideW = AccW + GuardW + 1;
  localparam int unsigned RotProductW = GuardW + TrigW;
  localparam int unsigned RotSumW = RotProductW + 1;
  localparam int unsigned RotShift = 17;

  // weight times sample, four products per antenna
  logic signed [ProductW-1:0] prod_ii[NumAntennas];
  logic signed [ProductW-1:0] prod_qq[NumAntennas];
  logic signed [ProductW-1:0] prod_iq[NumAntennas];
  logic signed [ProductW-1:0] prod_qi[NumAntennas];

  for (genvar a = 0; a < NumAntennas; a++) begin : g_antenna
    ykp_fe_mult #(
        .AW(WeightW),
        .BW(SampleW),
        .Stages(2)
    ) u_mult_ii (
        .clk(clk),
        .a(weight[a].i),
        .b(sample[a].i),
        .product(prod_ii[a])
    );
    ykp_fe_mult #(
        .AW(WeightW),
        .BW(SampleW),
        .Stages(2)
    ) u_mult_qq (
        .clk(clk),
        .a(weight[a].q),
        .b(sample[a].q),
        .product(prod_qq[a])
    );
    ykp_fe_mult #(
        .AW(WeightW),
        .BW(SampleW),
        .Stages(2)
    ) u_mult_iq (
        .clk(clk),
        .a(weight[a].i),
        .b(sample[a].q),
        .product(prod_iq[a])
    );
    ykp_fe_mult #(
        .AW(WeightW),
        .BW(SampleW),
        .Stages(2)
    ) u_mult_qi (
        .clk(clk),
        .a(weight[a].q),
        .b(sample[a].i),
        .product(prod_qi[a])
    );
  end

  // side inputs delayed to their stage
  logic [ScaleShiftW-1:0] scale_shift_d[5];
  logic signed [TrigW-1:0] cosine_d[7];
  logic signed [TrigW-1:0] sine_d[7];

  always_ff @(posedge clk) begin
    scale_shift_d[0] <= scale_shift;
    cosine_d[0] <= cosine;
    sine_d[0] <= sine;
    for (int s = 1; s < 7; s++) begin
      cosine_d[s] <= cosine_d[s-1];
      sine_d[s]   <= sine_d[s-1];
    end
    for (int s = 1; s < 5; s++) scale_shift_d[s] <= scale_shift_d[s-1];
  end

  // sum over antennas, two antennas per half
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfAntennas = NumAntennas / Halves;

  logic signed [AccW-1:0] half_i_q[Halves];
  logic signed [AccW-1:0] half_q_q[Halves];

  always_ff @(posedge clk) begin
    for (int h = 0; h < Halves; h++) begin
      logic signed [AccW-1:0] sum_i;
      logic signed [AccW-1:0] sum_q;
      sum_i = '0;
      sum_q = '0;
      for (int k = 0; k < HalfAntennas; k++) begin
        sum_i = sum_i + AccW'(prod_ii[h*HalfAntennas+k]) - AccW'(prod_qq[h*HalfAntennas+k]);
        sum_q = sum_q + AccW'(prod_iq[h*HalfAntennas+k]) + AccW'(prod_qi[h*HalfAntennas+k]);
      end
      half_i_q[h] <= sum_i;
      half_q_q[h] <= sum_q;
    end
  end

  // halves added over two cycles, low bits first with the carry kept
  localparam int unsigned LowW = AccW / 2;
  localparam int unsigned HighW = AccW - LowW;

  logic [LowW:0] low_i_q;
  logic [LowW:0] low_q_q;
  logic [HighW-1:0] high_i_q;
  logic [HighW-1:0] high_q_q;
  logic signed [AccW-1:0] acc_i_q;
  logic signed [AccW-1:0] acc_q_q;

  always_ff @(posedge clk) begin
    low_i_q  <= (LowW + 1)'(half_i_q[0][LowW-1:0]) + (LowW + 1)'(half_i_q[1][LowW-1:0]);
    low_q_q  <= (LowW + 1)'(half_q_q[0][LowW-1:0]) + (LowW + 1)'(half_q_q[1][LowW-1:0]);
    high_i_q <= half_i_q[0][AccW-1:LowW] + half_i_q[1][AccW-1:LowW];
    high_q_q <= half_q_q[0][AccW-1:LowW] + half_q_q[1][AccW-1:LowW];
    acc_i_q  <= {high_i_q + HighW'(low_i_q[LowW]), low_i_q[LowW-1:0]};
    acc_q_q  <= {high_q_q + HighW'(low_q_q[LowW]), low_q_q[LowW-1:0]};
  end

  // exponent shift to q14 with two guard bits. Rounding half up is the truncated shift plus the
  // first bit shifted out, added in the next cycle on the 18 bits that survive saturation.
  typedef struct packed {
    logic fits;
    logic negative;
    logic round;
    logic [GuardW-1:0] value;
  } truncated_t;

  function automatic truncated_t truncate_to_guard(input logic signed [AccW-1:0] value,
                                                   input logic [ScaleShiftW-1:0] amount);
    logic signed [WideW-1:0] wide;
    logic signed [WideW-1:0] shifted;
    logic [WideW-1:0] below;
    truncated_t truncated;
    wide = WideW'(value) <<< GuardW;
    shifted = wide >>> amount;
    below = wide << (WideW'(WideW) - WideW'(amount));
    truncated.fits = shifted[WideW-1:GuardW-1] == '0 || shifted[WideW-1:GuardW-1] == '1;
    truncated.negative = shifted[WideW-1];
    truncated.round = amount != '0 && below[WideW-1];
    truncated.value = shifted[GuardW-1:0];
    return truncated;
  endfunction

  function automatic logic signed [GuardW-1:0] round_to_guard(input truncated_t truncated);
    logic [GuardW-1:0] largest;
    largest = GuardW'((1 << (GuardW - 1)) - 1);
    if (!truncated.fits) return truncated.negative ? ~largest : largest;
    if (truncated.round && truncated.value == largest) return largest;
    return truncated.value + GuardW'(truncated.round);
  endfunction

  truncated_t truncated_i_q;
  truncated_t truncated_q_q;
  logic signed [GuardW-1:0] guard_i_q;
  logic signed [GuardW-1:0] guard_q_q;

  always_ff @(posedge clk) begin
    truncated_i_q <= truncate_to_guard(acc_i_q, scale_shift_d[4]);
    truncated_q_q <= truncate_to_guard(acc_q_q, scale_shift_d[4]);
    guard_i_q <= round_to_guard(truncated_i_q);
    guard_q_q <= round_to_guard(truncated_q_q);
  end

  // slope rotation
  logic signed [RotProductW-1:0] rot_ic;
  logic signed [RotProductW-1:0] rot_qs;
  logic signed [RotProductW-1:0] rot_is;
  logic signed [RotProductW-1:0] rot_qc;

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(3)
  ) u_rot_ic (
      .clk(clk),
      .a(guard_i_q),
      .b(cosine_d[6]),
      .product(rot_ic)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(3)
  ) u_rot_qs (
      .clk(clk),
      .a(guard_q_q),
      .b(sine_d[6]),
      .product(rot_qs)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(3)
  ) u_rot_is (
      .clk(clk),
      .a(guard_i_q),
      .b(sine_d[6]),
      .product(rot_is)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(3)
  ) u_rot_qc (
      .clk(clk),
      .a(guard_q_q),
      .b(cosine_d[6]),
      .product(rot_qc)
  );

  // round to q12 and saturate
  function automatic logic signed [SampleW-1:0] round_out(input logic signed [RotSumW-1:0] value);
    logic signed [RotSumW-1:0] shifted;
    shifted = (value + RotSumW'(1 << (RotShift - 1))) >>> RotShift;
    if (shifted > RotSumW'((1 << (SampleW - 1)) - 1)) return SampleW'((1 << (SampleW - 1)) - 1);
    if (shifted < -RotSumW'(1 << (SampleW - 1))) return SampleW'(-(1 << (SampleW - 1)));
    return SampleW'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    symbol.i <= round_out(RotSumW'(rot_ic) - RotSumW'(rot_qs));
    symbol.q <= round_out(RotSumW'(rot_is) + RotSumW'(rot_qc));
  end

endmodule
