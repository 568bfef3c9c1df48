module ykp_fe_mult #(
    parameter int unsigned AW = 18,
    parameter int unsigned BW = 18,
    parameter int unsigned Stages = 2
) (
    input  logic                    clk,
    input  logic signed [   AW-1:0] a,
    input  logic signed [   BW-1:0] b,
    output logic signed [AW+BW-1:0] product
);

  localparam int unsigned ALowW = AW / 2;
  localparam int unsigned AHighW = AW - ALowW;
  localparam int unsigned BLowW = BW / 2;
  localparam int unsigned BHighW = BW - BLowW;
  localparam int unsigned ProductW = AW + BW;

  // stage 1: four partial products; the low parts are unsigned, the high parts signed
  logic signed [ALowW:0] a_low;
  logic signed [BLowW:0] b_low;
  logic signed [AHighW-1:0] a_high;
  logic signed [BHighW-1:0] b_high;

  assign a_low  = $signed({1'b0, a[ALowW-1:0]});
  assign b_low  = $signed({1'b0, b[BLowW-1:0]});
  assign a_high = a[AW-1:ALowW];
  assign b_high = b[BW-1:BLowW];

  logic signed [ALowW+BLowW+1:0] low_low_q;
  logic signed [ALowW+BHighW:0] low_high_q;
  logic signed [AHighW+BLowW:0] high_low_q;
  logic signed [AHighW+BHighW-1:0] high_high_q;

  always_ff @(posedge clk) begin
    low_low_q   <= a_low * b_low;
    low_high_q  <= a_low * b_high;
    high_low_q  <= a_high * b_low;
    high_high_q <= a_high * b_high;
  end

  if (Stages == 3) begin : g_three_stages
    // a product wider than 16x16 adds its partial products in two stages
    logic signed [ProductW-1:0] high_sum_q;
    logic signed [ProductW-1:0] low_sum_q;

    always_ff @(posedge clk) begin
      high_sum_q <= (ProductW'(high_high_q) <<< BLowW) + ProductW'(high_low_q);
      low_sum_q  <= (ProductW'(low_high_q) <<< BLowW) + ProductW'(low_low_q);
    end

    always_ff @(posedge clk) begin
      product <= (high_sum_q <<< ALowW) + low_sum_q;
    end
  end else begin : g_two_stages
    // stage 2: sum
    always_ff @(posedge clk) begin
      product <= (ProductW'(high_high_q) <<< (ALowW + BLowW)) +
          (ProductW'(high_low_q) <<< ALowW) + (ProductW'(low_high_q) <<< BLowW) +
          ProductW'(low_low_q);
    end
  end

endmodule
