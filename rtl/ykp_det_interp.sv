module ykp_det_interp
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input pdp_t peak,
    input pdp_t left,
    input pdp_t right,
    output logic signed [CorrW-1:0] correction
);

  localparam int unsigned SumW = PdpW + 1;
  localparam int unsigned CurveW = PdpW + 3;
  localparam int unsigned QuotW = PdpW + 7;
  localparam logic signed [CorrW-1:0] HalfPoint = CorrW'(8);

  // neighbour sum and difference
  logic [SumW-1:0] sum_s1;
  logic signed [SumW:0] diff_s1;
  pdp_t peak_s1;

  always_ff @(posedge clk) begin
    sum_s1  <= {1'b0, left} + {1'b0, right};
    diff_s1 <= $signed({2'b00, right}) - $signed({2'b00, left});
    peak_s1 <= peak;
  end

  // curvature d = 2 peak - left - right, numerator magnitude
  logic signed [CurveW-1:0] curve_s2;
  logic [PdpW-1:0] magnitude_s2;
  logic negative_s2;
  logic zero_s2;
  logic [PdpW-1:0] diff_abs;

  assign diff_abs = diff_s1[SumW] ? PdpW'(-diff_s1) : PdpW'(diff_s1);

  always_ff @(posedge clk) begin
    curve_s2 <= $signed({2'b00, peak_s1, 1'b0}) - $signed({2'b00, sum_s1});
    magnitude_s2 <= diff_abs;
    negative_s2 <= diff_s1[SumW];
    zero_s2 <= (diff_s1 == '0);
  end

  // quotient of (16 |n| + d) by 2 d, saturated at 8
  logic [QuotW-1:0] dividend_s3;
  logic [QuotW-1:0] divisor_s3;
  logic concave_s3;
  logic negative_s3;
  logic zero_s3;

  always_ff @(posedge clk) begin
    concave_s3 <= (curve_s2 > 0);
    negative_s3 <= negative_s2;
    zero_s3 <= zero_s2;
    dividend_s3 <= {3'b000, magnitude_s2, 4'b0000} + QuotW'(curve_s2[CurveW-2:0]);
    divisor_s3 <= QuotW'({curve_s2[CurveW-2:0], 1'b0});
  end

  logic [QuotW-1:0] rem_s4;
  logic [QuotW-1:0] divisor_s4;
  logic saturate_s4;
  logic concave_s4;
  logic negative_s4;
  logic zero_s4;

  always_ff @(posedge clk) begin
    rem_s4 <= dividend_s3;
    divisor_s4 <= divisor_s3;
    saturate_s4 <= (dividend_s3 >= {divisor_s3[QuotW-4:0], 3'b000});
    concave_s4 <= concave_s3;
    negative_s4 <= negative_s3;
    zero_s4 <= zero_s3;
  end

  // three restoring steps for quotient bits 2..0
  logic [QuotW-1:0] rem_s5;
  logic [QuotW-1:0] divisor_s5;
  logic [2:0] quot_s5;
  logic saturate_s5;
  logic concave_s5;
  logic negative_s5;
  logic zero_s5;

  always_ff @(posedge clk) begin
    divisor_s5 <= divisor_s4;
    saturate_s5 <= saturate_s4;
    concave_s5 <= concave_s4;
    negative_s5 <= negative_s4;
    zero_s5 <= zero_s4;
    if (rem_s4 >= {divisor_s4[QuotW-3:0], 2'b00}) begin
      rem_s5  <= rem_s4 - {divisor_s4[QuotW-3:0], 2'b00};
      quot_s5 <= 3'b100;
    end else begin
      rem_s5  <= rem_s4;
      quot_s5 <= 3'b000;
    end
  end

  logic [QuotW-1:0] rem_s6;
  logic [QuotW-1:0] divisor_s6;
  logic [2:0] quot_s6;
  logic saturate_s6;
  logic concave_s6;
  logic negative_s6;
  logic zero_s6;

  always_ff @(posedge clk) begin
    divisor_s6 <= divisor_s5;
    saturate_s6 <= saturate_s5;
    concave_s6 <= concave_s5;
    negative_s6 <= negative_s5;
    zero_s6 <= zero_s5;
    if (rem_s5 >= {divisor_s5[QuotW-2:0], 1'b0}) begin
      rem_s6  <= rem_s5 - {divisor_s5[QuotW-2:0], 1'b0};
      quot_s6 <= quot_s5 | 3'b010;
    end else begin
      rem_s6  <= rem_s5;
      quot_s6 <= quot_s5;
    end
  end

  logic [CorrW-1:0] magnitude_s7;
  logic concave_s7;
  logic negative_s7;
  logic zero_s7;

  always_ff @(posedge clk) begin
    concave_s7 <= concave_s6;
    negative_s7 <= negative_s6;
    zero_s7 <= zero_s6;
    if (saturate_s6) magnitude_s7 <= HalfPoint;
    else if (rem_s6 >= divisor_s6) magnitude_s7 <= {2'b00, quot_s6 | 3'b001};
    else magnitude_s7 <= {2'b00, quot_s6};
  end

  // a flat or convex peak moves half a point towards the larger neighbour
  always_ff @(posedge clk) begin
    if (zero_s7) correction <= '0;
    else if (!concave_s7) correction <= negative_s7 ? -HalfPoint : HalfPoint;
    else correction <= negative_s7 ? -$signed(magnitude_s7) : $signed(magnitude_s7);
  end

endmodule
