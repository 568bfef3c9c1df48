module ykp_decim
  import ykp_pkg::*;
  import ykp_fe_coef_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic  [1:0] in_valid,
    input  logic  [1:0] in_ctx,
    input  logic  [1:0] in_first,
    input  logic  [1:0] in_short,
    input  cplx_t [1:0] in_data,
    output logic  [1:0] out_valid,
    output logic        out_ctx,
    output logic        out_first,
    output cplx_t       out_data
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned MidW = SampleW + 2;

  logic [Lanes-1:0] three_valid;
  logic [Lanes-1:0] three_ctx;
  logic [Lanes-1:0] three_first;
  logic [Lanes-1:0] three_short;
  logic [Lanes-1:0][MidW-1:0] three_i;
  logic [Lanes-1:0][MidW-1:0] three_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic one_valid;
    logic one_ctx;
    logic one_first;
    logic one_short;
    logic signed [MidW-1:0] one_i;
    logic signed [MidW-1:0] one_q;

    // 30.72 to 15.36 Msps
    ykp_decim_hb #(
        .Pairs(2),
        .InW  (SampleW),
        .OutW (MidW),
        .Shift(CoefFrac - 2),
        .Coef (HalfbandCoef1)
    ) u_stage1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[l]),
        .in_ctx   (in_ctx[l]),
        .in_first (in_first[l]),
        .in_short (in_short[l]),
        .in_i     (in_data[l].i),
        .in_q     (in_data[l].q),
        .out_valid(one_valid),
        .out_ctx  (one_ctx),
        .out_first(one_first),
        .out_short(one_short),
        .out_i    (one_i),
        .out_q    (one_q)
    );

    logic two_valid;
    logic two_ctx;
    logic two_first;
    logic two_short;
    logic signed [MidW-1:0] two_i;
    logic signed [MidW-1:0] two_q;

    // 15.36 to 7.68 Msps
    ykp_decim_hb #(
        .Pairs(2),
        .InW  (MidW),
        .OutW (MidW),
        .Shift(CoefFrac),
        .Coef (HalfbandCoef2)
    ) u_stage2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (one_valid),
        .in_ctx   (one_ctx),
        .in_first (one_first),
        .in_short (one_short),
        .in_i     (one_i),
        .in_q     (one_q),
        .out_valid(two_valid),
        .out_ctx  (two_ctx),
        .out_first(two_first),
        .out_short(two_short),
        .out_i    (two_i),
        .out_q    (two_q)
    );

    // 7.68 to 3.84 Msps
    ykp_decim_hb #(
        .Pairs(3),
        .InW  (MidW),
        .OutW (MidW),
        .Shift(CoefFrac),
        .Coef (HalfbandCoef3)
    ) u_stage3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (two_valid),
        .in_ctx   (two_ctx),
        .in_first (two_first),
        .in_short (two_short),
        .in_i     (two_i),
        .in_q     (two_q),
        .out_valid(three_valid[l]),
        .out_ctx  (three_ctx[l]),
        .out_first(three_first[l]),
        .out_short(three_short[l]),
        .out_i    (three_i[l]),
        .out_q    (three_q[l])
    );
  end

  // 3.84 to 1.28 or 1.92 Msps, one engine for both lanes
  ykp_decim_final #(
      .InW  (MidW),
      .OutW (SampleW),
      .Shift(CoefFrac + 2)
  ) u_final (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (three_valid),
      .in_ctx   (three_ctx),
      .in_first (three_first),
      .in_short (three_short),
      .in_i     (three_i),
      .in_q     (three_q),
      .out_valid(out_valid),
      .out_ctx  (out_ctx),
      .out_first(out_first),
      .out_i    (out_data.i),
      .out_q    (out_data.q)
  );

endmodule
