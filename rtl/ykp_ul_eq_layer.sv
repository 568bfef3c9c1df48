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
  logic [ScaleShiftW-1:0] scale_shift_d[3];
  logic signed [TrigW-1:0] cosine_d[4];
  logic signed [TrigW-1:0] sine_d[4];

  always_ff @(posedge clk) begin
    scale_shift_d[0] <= scale_shift;
    cosine_d[0] <= cosine;
    sine_d[0] <= sine;
    for (int s = 1; s < 4; s++) begin
      cosine_d[s] <= cosine_d[s-1];
      sine_d[s]   <= sine_d[s-1];
    end
    for (int s = 1; s < 3; s++) scale_shift_d[s] <= scale_shift_d[s-1];
  end

  // sum over antennas
  logic signed [AccW-1:0] acc_i_q;
  logic signed [AccW-1:0] acc_q_q;

  always_ff @(posedge clk) begin
    logic signed [AccW-1:0] sum_i;
    logic signed [AccW-1:0] sum_q;
    sum_i = '0;
    sum_q = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      sum_i = sum_i + AccW'(prod_ii[a]) - AccW'(prod_qq[a]);
      sum_q = sum_q + AccW'(prod_iq[a]) + AccW'(prod_qi[a]);
    end
    acc_i_q <= sum_i;
    acc_q_q <= sum_q;
  end

  // exponent shift to q14 with two guard bits
  function automatic logic signed [GuardW-1:0] scale_to_guard(input logic signed [AccW-1:0] value,
                                                              input logic [ScaleShiftW-1:0] amount);
    logic signed [WideW-1:0] wide;
    logic signed [WideW-1:0] bias;
    logic signed [WideW-1:0] shifted;
    wide = WideW'(value) <<< GuardW;
    bias = (amount == '0) ? '0 : (WideW'(1) <<< (amount - 1'b1));
    shifted = (wide + bias) >>> amount;
    if (shifted > WideW'((1 << (GuardW - 1)) - 1)) return GuardW'((1 << (GuardW - 1)) - 1);
    if (shifted < -WideW'(1 << (GuardW - 1))) return GuardW'(-(1 << (GuardW - 1)));
    return GuardW'(shifted);
  endfunction

  logic signed [GuardW-1:0] guard_i_q;
  logic signed [GuardW-1:0] guard_q_q;

  always_ff @(posedge clk) begin
    guard_i_q <= scale_to_guard(acc_i_q, scale_shift_d[2]);
    guard_q_q <= scale_to_guard(acc_q_q, scale_shift_d[2]);
  end

  // slope rotation
  logic signed [RotProductW-1:0] rot_ic;
  logic signed [RotProductW-1:0] rot_qs;
  logic signed [RotProductW-1:0] rot_is;
  logic signed [RotProductW-1:0] rot_qc;

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(2)
  ) u_rot_ic (
      .clk(clk),
      .a(guard_i_q),
      .b(cosine_d[3]),
      .product(rot_ic)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(2)
  ) u_rot_qs (
      .clk(clk),
      .a(guard_q_q),
      .b(sine_d[3]),
      .product(rot_qs)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(2)
  ) u_rot_is (
      .clk(clk),
      .a(guard_i_q),
      .b(sine_d[3]),
      .product(rot_is)
  );

  ykp_fe_mult #(
      .AW(GuardW),
      .BW(TrigW),
      .Stages(2)
  ) u_rot_qc (
      .clk(clk),
      .a(guard_q_q),
      .b(cosine_d[3]),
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
