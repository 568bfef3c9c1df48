module ykp_decim_hb
  import ykp_fe_coef_pkg::*;
#(
    parameter int unsigned Pairs = 2,
    parameter int unsigned InW = 16,
    parameter int unsigned OutW = 18,
    parameter int unsigned Shift = 15,
    parameter logic signed [Pairs-1:0][CoefW-1:0] Coef = '0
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
    output logic                   out_short,
    output logic signed [OutW-1:0] out_i,
    output logic signed [OutW-1:0] out_q
);

  localparam int unsigned PairW = InW + 1;
  localparam int unsigned AccW = PairW + CoefW + $clog2(Pairs + 1) + 1;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (Shift - 1);

  typedef struct packed {
    logic valid;
    logic ctx;
    logic first;
    logic short_seq;
    logic signed [InW-1:0] centre_i;
    logic signed [InW-1:0] centre_q;
  } side_t;

  // pair sums
  side_t tap_side;
  logic [Pairs-1:0][PairW-1:0] pair_i;
  logic [Pairs-1:0][PairW-1:0] pair_q;

  ykp_decim_taps #(
      .Pairs(Pairs),
      .InW  (InW)
  ) u_taps (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ctx    (in_ctx),
      .in_first  (in_first),
      .in_short  (in_short),
      .in_i      (in_i),
      .in_q      (in_q),
      .emit_valid(tap_side.valid),
      .emit_ctx  (tap_side.ctx),
      .emit_first(tap_side.first),
      .emit_short(tap_side.short_seq),
      .pair_i    (pair_i),
      .pair_q    (pair_q),
      .centre_i  (tap_side.centre_i),
      .centre_q  (tap_side.centre_q)
  );

  // products over two stages: the halves of each pair sum times its coefficient are
  // registered, and the sum stage adds them with the centre tap
  localparam int unsigned LowW = PairW / 2;
  localparam int unsigned HighW = PairW - LowW;

  logic signed [LowW+CoefW:0] low_i_q[Pairs];
  logic signed [LowW+CoefW:0] low_q_q[Pairs];
  logic signed [HighW+CoefW-1:0] high_i_q[Pairs];
  logic signed [HighW+CoefW-1:0] high_q_q[Pairs];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Pairs; k++) begin
      low_i_q[k]  <= $signed({1'b0, pair_i[k][LowW-1:0]}) * $signed(Coef[k]);
      low_q_q[k]  <= $signed({1'b0, pair_q[k][LowW-1:0]}) * $signed(Coef[k]);
      high_i_q[k] <= $signed(pair_i[k][PairW-1:LowW]) * $signed(Coef[k]);
      high_q_q[k] <= $signed(pair_q[k][PairW-1:LowW]) * $signed(Coef[k]);
    end
  end

  side_t partial_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_side_q.valid <= 1'b0;
    end else begin
      partial_side_q.valid <= tap_side.valid;
    end
  end

  always_ff @(posedge clk) begin
    partial_side_q.ctx <= tap_side.ctx;
    partial_side_q.first <= tap_side.first;
    partial_side_q.short_seq <= tap_side.short_seq;
    partial_side_q.centre_i <= tap_side.centre_i;
    partial_side_q.centre_q <= tap_side.centre_q;
  end

  // sum with the centre tap of one half
  logic [ShiftedW-1:0] acc_i_q;
  logic [ShiftedW-1:0] acc_q_q;
  logic signed [AccW-1:0] acc_i_d;
  logic signed [AccW-1:0] acc_q_d;
  logic acc_valid_q;
  logic acc_ctx_q;
  logic acc_first_q;
  logic acc_short_q;

  always_comb begin
    logic signed [AccW-1:0] sum_i;
    logic signed [AccW-1:0] sum_q;
    sum_i = (AccW'(partial_side_q.centre_i) <<< (CoefFrac - 1)) + Half;
    sum_q = (AccW'(partial_side_q.centre_q) <<< (CoefFrac - 1)) + Half;
    for (int k = 0; k < Pairs; k++) begin
      sum_i = sum_i + (AccW'(high_i_q[k]) <<< LowW) + AccW'(low_i_q[k]);
      sum_q = sum_q + (AccW'(high_q_q[k]) <<< LowW) + AccW'(low_q_q[k]);
    end
    acc_i_d = sum_i;
    acc_q_d = sum_q;
  end

  // bits below the output precision are dropped
  logic unused_fraction;
  assign unused_fraction = ^{acc_i_d[Shift-1:0], acc_q_d[Shift-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= partial_side_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    acc_ctx_q   <= partial_side_q.ctx;
    acc_first_q <= partial_side_q.first;
    acc_short_q <= partial_side_q.short_seq;
    acc_i_q     <= acc_i_d[AccW-1:Shift];
    acc_q_q     <= acc_q_d[AccW-1:Shift];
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
      out_valid <= acc_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_ctx   <= acc_ctx_q;
    out_first <= acc_first_q;
    out_short <= acc_short_q;
    out_i     <= saturate(acc_i_q);
    out_q     <= saturate(acc_q_q);
  end

endmodule
