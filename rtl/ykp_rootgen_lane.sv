module ykp_rootgen_lane
  import ykp_pkg::*;
#(
    parameter int unsigned PhaseModW = NzcW + 1
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic load_short,
    input logic [PointW-1:0] load_index,
    input logic [PhaseModW-1:0] load_phase,
    input logic [PhaseModW-1:0] load_step,
    input logic [PhaseModW-1:0] load_two_a,
    input logic [PhaseModW-1:0] load_a_plus_b,
    output logic bin_valid,
    output cplx_t bin
);

  localparam int unsigned IndexW = PointW;
  localparam int unsigned FoldW = PhaseModW + 1;
  localparam int unsigned TableW = SampleW - 1;

  // recursion state
  logic active_q;
  logic short_q;
  logic [IndexW-1:0] pairs_left_q;
  logic [IndexW-1:0] index_q;
  logic [PhaseModW-1:0] phase_q;
  logic [PhaseModW-1:0] step_q;
  logic [PhaseModW-1:0] two_a_q;
  logic [PhaseModW-1:0] a_plus_b_q;

  logic [PhaseModW-1:0] nzc;
  logic [PhaseModW-1:0] two_nzc;
  logic [IndexW-1:0] last_index;
  logic [PhaseModW:0] phase_sum;
  logic [PhaseModW:0] step_sum;

  assign nzc = short_q ? PhaseModW'(NzcShort) : PhaseModW'(NzcLong);
  assign two_nzc = {nzc[PhaseModW-2:0], 1'b0};
  assign last_index = short_q ? IndexW'(FftShort - 1) : IndexW'(FftLong - 1);
  assign phase_sum = {1'b0, phase_q} + {1'b0, step_q};
  assign step_sum = {1'b0, step_q} + {1'b0, two_a_q};

  function automatic logic [PhaseModW-1:0] wrap(input logic [PhaseModW:0] sum,
                                                input logic [PhaseModW-1:0] modulus);
    if (sum >= {1'b0, modulus}) return PhaseModW'(sum - {1'b0, modulus});
    return sum[PhaseModW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pairs_left_q <= '0;
    end else if (load) begin
      active_q <= 1'b1;
      pairs_left_q <= load_short ? IndexW'(FftShort / 2 - 1) : IndexW'(FftLong / 2 - 1);
    end else if (active_q) begin
      pairs_left_q <= pairs_left_q - 1'b1;
      if (pairs_left_q == '0) active_q <= 1'b0;
    end
  end

  // the subcarrier index wraps at M, where the phase restarts at k = 0
  always_ff @(posedge clk) begin
    if (load) begin
      short_q <= load_short;
      index_q <= load_index;
      phase_q <= load_phase;
      step_q <= load_step;
      two_a_q <= load_two_a;
      a_plus_b_q <= load_a_plus_b;
    end else if (active_q && index_q == last_index) begin
      index_q <= '0;
      phase_q <= '0;
      step_q  <= a_plus_b_q;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
      phase_q <= wrap(phase_sum, two_nzc);
      step_q  <= wrap(step_sum, two_nzc);
    end
  end

  // sine and cosine positions on a grid of 4 nzc per turn
  logic valid_s2;
  logic short_s2;
  logic zero_s2;
  logic [FoldW-1:0] sin_pos_s2;
  logic [FoldW-1:0] cos_pos_s2;
  logic [FoldW-1:0] nzc_wide;
  logic [FoldW-1:0] four_nzc;
  logic [FoldW:0] cos_sum;

  assign nzc_wide = FoldW'(nzc);
  assign four_nzc = {nzc_wide[FoldW-3:0], 2'b00};
  assign cos_sum  = {1'b0, phase_q, 1'b0} + {1'b0, nzc_wide};

  always_ff @(posedge clk) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= active_q;
  end

  always_ff @(posedge clk) begin
    short_s2 <= short_q;
    zero_s2 <= ({1'b0, index_q} >= nzc);
    sin_pos_s2 <= {phase_q, 1'b0};
    if (cos_sum >= {1'b0, four_nzc}) begin
      cos_pos_s2 <= FoldW'(cos_sum - {1'b0, four_nzc});
    end else begin
      cos_pos_s2 <= cos_sum[FoldW-1:0];
    end
  end

  // quadrant fold onto the quarter wave
  logic valid_s3;
  logic short_s3;
  logic zero_s3;
  logic [IndexW-1:0] sin_index_s3;
  logic [IndexW-1:0] cos_index_s3;
  logic sin_negate_s3;
  logic cos_negate_s3;
  logic [IndexW-1:0] sin_index;
  logic [IndexW-1:0] cos_index;
  logic sin_negate;
  logic cos_negate;

  function automatic logic [IndexW:0] fold(input logic [FoldW-1:0] position,
                                           input logic [FoldW-1:0] length);
    logic [FoldW-1:0] twice;
    logic [FoldW-1:0] thrice;
    logic [FoldW-1:0] four;
    twice  = {length[FoldW-2:0], 1'b0};
    thrice = twice + length;
    four   = {length[FoldW-3:0], 2'b00};
    if (position < length) return {1'b0, IndexW'(position)};
    if (position < twice) return {1'b0, IndexW'(twice - position)};
    if (position < thrice) return {1'b1, IndexW'(position - twice)};
    return {1'b1, IndexW'(four - position)};
  endfunction

  logic [FoldW-1:0] fold_length;
  assign fold_length = short_s2 ? FoldW'(NzcShort) : FoldW'(NzcLong);
  assign {sin_negate, sin_index} = fold(sin_pos_s2, fold_length);
  assign {cos_negate, cos_index} = fold(cos_pos_s2, fold_length);

  always_ff @(posedge clk) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    short_s3 <= short_s2;
    zero_s3 <= zero_s2;
    sin_index_s3 <= sin_index;
    cos_index_s3 <= cos_index;
    sin_negate_s3 <= sin_negate;
    cos_negate_s3 <= cos_negate;
  end

  // table lookup
  logic valid_s4;
  logic zero_s4;
  logic sin_negate_s4;
  logic cos_negate_s4;
  logic [TableW-1:0] sin_value_s4;
  logic [TableW-1:0] cos_value_s4;

  ykp_rootgen_sine u_sine (
      .clk(clk),
      .short_seq(short_s3),
      .index(sin_index_s3),
      .value(sin_value_s4)
  );

  ykp_rootgen_sine u_cosine (
      .clk(clk),
      .short_seq(short_s3),
      .index(cos_index_s3),
      .value(cos_value_s4)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    zero_s4 <= zero_s3;
    sin_negate_s4 <= sin_negate_s3;
    cos_negate_s4 <= cos_negate_s3;
  end

  // sign and unoccupied bins
  function automatic logic signed [SampleW-1:0] signed_value(input logic [TableW-1:0] magnitude,
                                                             input logic negate);
    logic signed [SampleW-1:0] wide;
    wide = $signed({1'b0, magnitude});
    return negate ? -wide : wide;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) bin_valid <= 1'b0;
    else bin_valid <= valid_s4;
  end

  always_ff @(posedge clk) begin
    if (zero_s4) begin
      bin.i <= '0;
      bin.q <= '0;
    end else begin
      bin.i <= signed_value(cos_value_s4, cos_negate_s4);
      bin.q <= signed_value(sin_value_s4, sin_negate_s4);
    end
  end

endmodule
