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

  // own copy of the window, away from the threshold products
  pdp_t peak_s0;
  pdp_t left_s0;
  pdp_t right_s0;

  always_ff @(posedge clk) begin
    peak_s0  <= peak;
    left_s0  <= left;
    right_s0 <= right;
  end

  // neighbour sum and difference, low halves first with their carries registered
  localparam int unsigned LowPartW = PdpW / 2;
  localparam int unsigned HighPartW = PdpW - LowPartW;

  logic [LowPartW:0] sum_low_s1a;
  logic [LowPartW:0] diff_low_s1a;
  logic [HighPartW-1:0] left_high_s1a;
  logic [HighPartW-1:0] right_high_s1a;
  pdp_t peak_s1a;

  always_ff @(posedge clk) begin
    sum_low_s1a <= {1'b0, left_s0[LowPartW-1:0]} + {1'b0, right_s0[LowPartW-1:0]};
    diff_low_s1a <= {1'b0, right_s0[LowPartW-1:0]} - {1'b0, left_s0[LowPartW-1:0]};
    left_high_s1a <= left_s0[PdpW-1:LowPartW];
    right_high_s1a <= right_s0[PdpW-1:LowPartW];
    peak_s1a <= peak_s0;
  end

  logic [SumW-1:0] sum_s1;
  logic signed [SumW:0] diff_s1;
  pdp_t peak_s1;

  always_ff @(posedge clk) begin
    sum_s1 <= {
      {1'b0, left_high_s1a} + {1'b0, right_high_s1a} + (HighPartW + 1)'(sum_low_s1a[LowPartW]),
      sum_low_s1a[LowPartW-1:0]
    };
    diff_s1 <= {
      $signed(
          {2'b00, right_high_s1a}
      ) - $signed(
          {2'b00, left_high_s1a}
      ) - $signed(
          (HighPartW + 2)'(diff_low_s1a[LowPartW])
      ),
      diff_low_s1a[LowPartW-1:0]
    };
    peak_s1 <= peak_s1a;
  end

  // curvature d = 2 peak - left - right in two halves, numerator magnitude
  localparam int unsigned CurveLowW = CurveW / 2;
  localparam int unsigned CurveHighW = CurveW - CurveLowW;

  logic [CurveW-1:0] twice_peak;
  logic [CurveW-1:0] sum_wide;
  logic [CurveLowW:0] curve_low_s2a;
  logic [CurveHighW-1:0] twice_high_s2a;
  logic [CurveHighW-1:0] sum_high_s2a;
  logic [PdpW-1:0] magnitude_s2a;
  logic negative_s2a;
  logic zero_s2a;
  logic [PdpW-1:0] diff_abs;

  assign twice_peak = {2'b00, peak_s1, 1'b0};
  assign sum_wide   = CurveW'(sum_s1);
  assign diff_abs   = diff_s1[SumW] ? PdpW'(-diff_s1) : PdpW'(diff_s1);

  always_ff @(posedge clk) begin
    curve_low_s2a <= {1'b0, twice_peak[CurveLowW-1:0]} - {1'b0, sum_wide[CurveLowW-1:0]};
    twice_high_s2a <= twice_peak[CurveW-1:CurveLowW];
    sum_high_s2a <= sum_wide[CurveW-1:CurveLowW];
    magnitude_s2a <= diff_abs;
    negative_s2a <= diff_s1[SumW];
    zero_s2a <= (diff_s1 == '0);
  end

  logic signed [CurveW-1:0] curve_s2;
  logic [PdpW-1:0] magnitude_s2;
  logic negative_s2;
  logic zero_s2;

  always_ff @(posedge clk) begin
    curve_s2 <= {
      twice_high_s2a - sum_high_s2a - CurveHighW'(curve_low_s2a[CurveLowW]),
      curve_low_s2a[CurveLowW-1:0]
    };
    magnitude_s2 <= magnitude_s2a;
    negative_s2 <= negative_s2a;
    zero_s2 <= zero_s2a;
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

  // three restoring steps for quotient bits 2..0; the trial subtractions of bits 2 and 1 take
  // two cycles each, the low part first with its borrow registered
  localparam int unsigned LowW = QuotW / 2;
  localparam int unsigned HighW = QuotW - LowW;

  typedef struct packed {
    logic [QuotW-1:0] rem;
    logic [QuotW-1:0] divisor;
    logic [2:0] quot;
    logic saturate;
    logic concave;
    logic negative;
    logic zero;
  } step_t;

  typedef struct packed {
    step_t step;
    logic [LowW-1:0] low;
    logic borrow;
  } half_t;

  function automatic half_t low_trial(input step_t step, input int unsigned bit_index);
    half_t result;
    logic [LowW-1:0] subtrahend;
    logic [LowW:0] low;
    subtrahend = LowW'(step.divisor << bit_index);
    low = {1'b0, step.rem[LowW-1:0]} - {1'b0, subtrahend};
    result.step = step;
    result.low = low[LowW-1:0];
    result.borrow = low[LowW];
    return result;
  endfunction

  function automatic step_t high_trial(input half_t half, input int unsigned bit_index);
    step_t result;
    logic [HighW-1:0] subtrahend;
    logic [HighW:0] high;
    subtrahend = HighW'((half.step.divisor << bit_index) >> LowW);
    high = {1'b0, half.step.rem[QuotW-1:LowW]} - {1'b0, subtrahend} - (HighW + 1)'(half.borrow);
    result = half.step;
    if (!high[HighW]) begin
      result.rem = {high[HighW-1:0], half.low};
      result.quot[bit_index] = 1'b1;
    end
    return result;
  endfunction

  step_t step_s4;
  half_t half2_q;
  step_t step2_q;
  half_t half1_q;
  step_t step1_q;

  assign step_s4 = '{
          rem: rem_s4,
          divisor: divisor_s4,
          quot: 3'b000,
          saturate: saturate_s4,
          concave: concave_s4,
          negative: negative_s4,
          zero: zero_s4
      };

  always_ff @(posedge clk) begin
    half2_q <= low_trial(step_s4, 2);
    step2_q <= high_trial(half2_q, 2);
    half1_q <= low_trial(step2_q, 1);
    step1_q <= high_trial(half1_q, 1);
  end

  logic [QuotW-1:0] rem_s6;
  logic [QuotW-1:0] divisor_s6;
  logic [2:0] quot_s6;
  logic saturate_s6;
  logic concave_s6;
  logic negative_s6;
  logic zero_s6;

  assign rem_s6 = step1_q.rem;
  assign divisor_s6 = step1_q.divisor;
  assign quot_s6 = step1_q.quot;
  assign saturate_s6 = step1_q.saturate;
  assign concave_s6 = step1_q.concave;
  assign negative_s6 = step1_q.negative;
  assign zero_s6 = step1_q.zero;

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
