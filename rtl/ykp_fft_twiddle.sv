module ykp_fft_twiddle
  import ykp_pkg::*;
#(
    parameter int unsigned SpanLog2 = 10,
    parameter int unsigned MaskW = 10
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_first,
    input  logic              in_last,
    input  logic              in_sat,
    input  logic  [MaskW-1:0] in_mask,
    input  cplx_t             in_data,
    output logic              out_valid,
    output logic              out_first,
    output logic              out_last,
    output logic              out_sat,
    output logic  [MaskW-1:0] out_mask,
    output cplx_t             out_data
);

  localparam int unsigned Stages = 6;
  localparam int unsigned QuarterW = SpanLog2 - 2;
  localparam int unsigned AngleW = 10;
  localparam int unsigned MagW = 16;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned AccW = ProductW + 1;
  localparam int unsigned Frac = SampleW - 1;

  typedef logic signed [AccW-1:0] acc_t;

  logic [PointW-1:0] count_q;
  logic [PointW-1:0] index;
  logic [QuarterW-1:0] column;
  logic [SpanLog2-1:0] power;
  logic [AngleW-1:0] angle;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] last_q;
  logic [Stages-2:0] bypass_q;
  cplx_t data_q[Stages-1];

  logic [2:0] octant_q;
  logic [7:0] rom_index;
  logic [MagW-1:0] cos_mag;
  logic [MagW-1:0] sin_mag;
  logic [MagW-1:0] cos_pos;
  logic [MagW-1:0] cos_neg;
  logic [MagW-1:0] sin_pos;
  logic [MagW-1:0] sin_neg;
  logic signed [SampleW-1:0] w_re_q;
  logic signed [SampleW-1:0] w_im_q;

  // twiddle exponent n3 * (k1 + 2 k2) over the span, scaled to 1,024 points
  assign index  = in_first ? '0 : count_q;
  assign column = index[QuarterW-1:0];
  always_comb begin
    power = '0;
    if (index[SpanLog2-1]) power = power + SpanLog2'(column);
    if (index[SpanLog2-2]) power = power + (SpanLog2'(column) << 1);
  end
  assign angle = AngleW'(power) << (AngleW - SpanLog2);

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= index + 1'b1;
  end

  // control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
      first_q <= {first_q[Stages-2:0], in_valid & in_first};
      last_q  <= {last_q[Stages-2:0], in_valid & in_last};
    end
  end

  // stage mask and upstream saturation of the frame
  logic [MaskW-1:0] mask_q;
  logic upstream_sat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
      upstream_sat_q <= 1'b0;
    end else begin
      if (in_valid && in_first) mask_q <= in_mask;
      if (in_valid && in_last) upstream_sat_q <= in_sat;
    end
  end

  assign out_mask = mask_q;

  always_ff @(posedge clk) begin
    bypass_q  <= {bypass_q[Stages-3:0], (power == '0)};
    data_q[0] <= in_data;
    for (int s = 1; s < Stages - 1; s++) data_q[s] <= data_q[s-1];
  end

  // octant fold and table read in the cycle of the input
  assign rom_index = angle[7] ? (8'd128 - {1'b0, angle[6:0]}) : {1'b0, angle[6:0]};

  always_ff @(posedge clk) octant_q <= angle[9:7];

  ykp_fft_rom u_rom (
      .clk(clk),
      .index(rom_index),
      .cos_mag(cos_mag),
      .sin_mag(sin_mag)
  );

  // w = cos - j sin of the unfolded angle; a magnitude of 2^15 only
  // appears negated, except at angle 0, which is bypassed
  assign cos_pos = cos_mag;
  assign cos_neg = -cos_mag;
  assign sin_pos = sin_mag;
  assign sin_neg = -sin_mag;

  always_ff @(posedge clk) begin
    unique case (octant_q)
      3'd0: begin
        w_re_q <= cos_pos;
        w_im_q <= sin_neg;
      end
      3'd1: begin
        w_re_q <= sin_pos;
        w_im_q <= cos_neg;
      end
      3'd2: begin
        w_re_q <= sin_neg;
        w_im_q <= cos_neg;
      end
      3'd3: begin
        w_re_q <= cos_neg;
        w_im_q <= sin_neg;
      end
      3'd4: begin
        w_re_q <= cos_neg;
        w_im_q <= sin_pos;
      end
      3'd5: begin
        w_re_q <= sin_neg;
        w_im_q <= cos_pos;
      end
      3'd6: begin
        w_re_q <= sin_pos;
        w_im_q <= cos_pos;
      end
      default: begin
        w_re_q <= cos_pos;
        w_im_q <= sin_pos;
      end
    endcase
  end

  // products, in three pieces of the twiddle to meet the clock
  localparam int unsigned Pieces = 3;
  localparam int unsigned PieceW = 6;
  localparam int unsigned TopW = SampleW - (Pieces - 1) * PieceW;
  localparam int unsigned PartW = SampleW + PieceW + 1;

  typedef logic [Pieces-1:0][PartW-1:0] parts_t;

  function automatic parts_t product(input logic signed [SampleW-1:0] x,
                                     input logic signed [SampleW-1:0] w);
    parts_t part;
    for (int p = 0; p < Pieces - 1; p++) begin
      part[p] = PartW'(x) * PartW'($signed({1'b0, w[p*PieceW+:PieceW]}));
    end
    part[Pieces-1] = PartW'(x) * PartW'($signed(w[SampleW-1-:TopW]));
    return part;
  endfunction

  parts_t prod_rr_q;
  parts_t prod_qi_q;
  parts_t prod_ri_q;
  parts_t prod_qr_q;

  always_ff @(posedge clk) begin
    prod_rr_q <= product(data_q[1].i, w_re_q);
    prod_qi_q <= product(data_q[1].q, w_im_q);
    prod_ri_q <= product(data_q[1].i, w_im_q);
    prod_qr_q <= product(data_q[1].q, w_re_q);
  end

  // sums below and above bit Frac; a difference can make the low sum negative
  localparam int unsigned LowW = Frac + 4;
  localparam int unsigned HighW = AccW - Frac;
  localparam int unsigned CarryW = LowW - Frac;

  typedef logic signed [LowW-1:0] low_t;
  typedef logic [HighW-1:0] high_t;

  function automatic acc_t term(input logic [PartW-1:0] part, input int piece);
    return acc_t'($signed(part)) << (piece * PieceW);
  endfunction

  logic [Frac-1:0] low_re_q;
  logic [Frac-1:0] low_im_q;
  logic signed [CarryW-1:0] carry_re_q;
  logic signed [CarryW-1:0] carry_im_q;
  high_t high_re_q;
  high_t high_im_q;

  always_ff @(posedge clk) begin
    low_t  low_re;
    low_t  low_im;
    high_t high_re;
    high_t high_im;
    acc_t  plus;
    acc_t  minus;
    low_re  = '0;
    low_im  = '0;
    high_re = '0;
    high_im = '0;
    for (int p = 0; p < Pieces; p++) begin
      plus = term(prod_rr_q[p], p);
      minus = term(prod_qi_q[p], p);
      low_re = low_re + low_t'(plus[Frac-1:0]) - low_t'(minus[Frac-1:0]);
      high_re = high_re + plus[AccW-1:Frac] - minus[AccW-1:Frac];
      plus = term(prod_ri_q[p], p);
      minus = term(prod_qr_q[p], p);
      low_im = low_im + low_t'(plus[Frac-1:0]) + low_t'(minus[Frac-1:0]);
      high_im = high_im + plus[AccW-1:Frac] + minus[AccW-1:Frac];
    end
    low_re_q   <= low_re[Frac-1:0];
    low_im_q   <= low_im[Frac-1:0];
    carry_re_q <= low_re[LowW-1:Frac];
    carry_im_q <= low_im[LowW-1:Frac];
    high_re_q  <= high_re;
    high_im_q  <= high_im;
  end

  // sum above bit Frac, which holds the sign, and the bits below
  high_t acc_re_q;
  high_t acc_im_q;
  logic [Frac-1:0] rest_re_q;
  logic [Frac-1:0] rest_im_q;

  always_ff @(posedge clk) begin
    acc_re_q  <= high_re_q + high_t'(carry_re_q);
    acc_im_q  <= high_im_q + high_t'(carry_im_q);
    rest_re_q <= low_re_q;
    rest_im_q <= low_im_q;
  end

  // ties to even at the sample scale, then clamped
  function automatic high_t round(input high_t acc, input logic [Frac-1:0] rest);
    logic up;
    up = rest[Frac-1] && (rest[Frac-2:0] != '0 || acc[0]);
    return acc + high_t'(up);
  endfunction

  localparam int unsigned SignW = HighW - SampleW + 1;

  function automatic logic overflow(input logic [SignW-1:0] top);
    return !((&top) || !(|top));
  endfunction

  function automatic logic signed [SampleW-1:0] clamp(input high_t value);
    if (!overflow(value[HighW-1:SampleW-1])) return SampleW'(value);
    return value[HighW-1] ? {1'b1, {(SampleW - 1) {1'b0}}} : {1'b0, {(SampleW - 1) {1'b1}}};
  endfunction

  high_t rounded_re;
  high_t rounded_im;
  logic  sat_now;
  logic  sticky_q;
  logic  frame_sat_q;

  assign rounded_re = round(acc_re_q, rest_re_q);
  assign rounded_im = round(acc_im_q, rest_im_q);
  assign sat_now = valid_q[Stages-2] && !bypass_q[Stages-2] && (overflow(
      rounded_re[HighW-1:SampleW-1]
  ) || overflow(
      rounded_im[HighW-1:SampleW-1]
  ));

  always_ff @(posedge clk) begin
    if (bypass_q[Stages-2]) out_data <= data_q[Stages-2];
    else begin
      out_data.i <= clamp(rounded_re);
      out_data.q <= clamp(rounded_im);
    end
  end

  // saturation of the frame, handed on with its last output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 1'b0;
      frame_sat_q <= 1'b0;
    end else if (last_q[Stages-2]) begin
      sticky_q <= 1'b0;
      frame_sat_q <= sticky_q || sat_now || upstream_sat_q;
    end else if (sat_now) begin
      sticky_q <= 1'b1;
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_first = first_q[Stages-1];
  assign out_last  = last_q[Stages-1];
  assign out_sat   = frame_sat_q;

endmodule
