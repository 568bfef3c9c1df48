module ykp_fft_twiddle
  import ykp_pkg::*;
#(
    parameter int unsigned SpanLog2 = 10
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  logic  in_first,
    input  cplx_t in_data,
    output logic  out_valid,
    output logic  out_first,
    output cplx_t out_data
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
  logic [Stages-2:0] bypass_q;
  cplx_t data_q[Stages-1];

  logic [AngleW-1:0] angle_q;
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
  logic signed [ProductW-1:0] prod_rr_q;
  logic signed [ProductW-1:0] prod_qi_q;
  logic signed [ProductW-1:0] prod_ri_q;
  logic signed [ProductW-1:0] prod_qr_q;
  acc_t acc_re_q;
  acc_t acc_im_q;
  acc_t round_re;
  acc_t round_im;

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
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
      first_q <= {first_q[Stages-2:0], in_valid & in_first};
    end
  end

  always_ff @(posedge clk) begin
    bypass_q  <= {bypass_q[Stages-3:0], (power == '0)};
    data_q[0] <= in_data;
    for (int s = 1; s < Stages - 1; s++) data_q[s] <= data_q[s-1];
  end

  // octant fold and table read
  always_ff @(posedge clk) angle_q <= angle;
  assign rom_index = angle_q[7] ? (8'd128 - {1'b0, angle_q[6:0]}) : {1'b0, angle_q[6:0]};

  always_ff @(posedge clk) octant_q <= angle_q[9:7];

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

  // products of the registered operands
  always_ff @(posedge clk) begin
    prod_rr_q <= data_q[2].i * w_re_q;
    prod_qi_q <= data_q[2].q * w_im_q;
    prod_ri_q <= data_q[2].i * w_im_q;
    prod_qr_q <= data_q[2].q * w_re_q;
  end

  always_ff @(posedge clk) begin
    acc_re_q <= acc_t'(prod_rr_q) - acc_t'(prod_qi_q);
    acc_im_q <= acc_t'(prod_ri_q) + acc_t'(prod_qr_q);
  end

  // round half away from zero to the sample scale
  assign round_re = acc_re_q + acc_t'(1 << (Frac - 1)) - acc_t'(acc_re_q[AccW-1]);
  assign round_im = acc_im_q + acc_t'(1 << (Frac - 1)) - acc_t'(acc_im_q[AccW-1]);

  always_ff @(posedge clk) begin
    if (bypass_q[Stages-2]) out_data <= data_q[Stages-2];
    else begin
      out_data.i <= SampleW'(round_re >>> Frac);
      out_data.q <= SampleW'(round_im >>> Frac);
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_first = first_q[Stages-1];

endmodule
