module ykp_fft_core
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [4:0] in_shift,
    input logic [3:0] in_halvings,
    input cplx_t in_data,
    output logic long_idle,
    output logic out_valid,
    output logic out_first,
    output logic [PointW-1:0] out_bin,
    output cplx_t out_data,
    output exp_t out_exponent,
    output logic out_saturated
);

  localparam int unsigned ShiftW = 5;
  localparam int unsigned LongLog2 = 10;
  localparam int unsigned ShortLog2 = 8;
  localparam int unsigned AttrDepth = 4;
  localparam int unsigned AttrW = 1 + ExpW;
  localparam int unsigned LongCountW = 12;
  localparam int unsigned HalvingW = 4;
  localparam int unsigned MaskW = LongLog2;

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic [MaskW-1:0] mask_t;

  // x shifted left, or x / 2 rounded with ties to even
  function automatic sample_t scale(input sample_t x, input logic signed [ShiftW-1:0] shift);
    logic up;
    up = x[1] & x[0];
    if (shift[ShiftW-1]) return (x >>> 1) + sample_t'({1'b0, up});
    return x << shift[ShiftW-2:0];
  endfunction

  // the first h stages halve, bit i - 1 for stage i; a short frame's stages
  // start at bit 2
  function automatic mask_t stage_mask(input logic [HalvingW-1:0] halvings, input logic short_seq);
    mask_t mask;
    mask = ~(mask_t'('1) << halvings);
    if (short_seq) mask = mask << (LongLog2 - ShortLog2);
    return mask;
  endfunction

  logic signed [ShiftW-1:0] shift_q;
  logic short_q;
  logic signed [ShiftW-1:0] shift;
  logic short_frame;
  exp_t exponent;
  logic [PointW-1:0] in_count_q;
  logic [PointW-1:0] in_index;
  logic in_last;

  logic norm_valid_q;
  logic norm_first_q;
  logic norm_last_q;
  logic norm_short_q;
  mask_t norm_mask_q;
  cplx_t norm_data_q;

  logic attr_push;
  logic attr_pop;
  logic [AttrW-1:0] attr_head;
  logic attr_empty;
  logic attr_full;

  logic [LongCountW-1:0] long_count_q;

  // stage chain, one entry per butterfly or twiddle output
  logic p1a_valid, p1a_first, p1a_last, p1a_sat;
  logic p1b_valid, p1b_first, p1b_last, p1b_sat;
  logic t1_valid, t1_first, t1_last, t1_sat;
  logic p2_valid_q, p2_first_q, p2_last_q, p2_sat_q;
  logic p2a_valid, p2a_first, p2a_last, p2a_sat;
  logic p2b_valid, p2b_first, p2b_last, p2b_sat;
  logic t2_valid, t2_first, t2_last, t2_sat;
  logic p3a_valid, p3a_first, p3a_last, p3a_sat;
  logic p3b_valid, p3b_first, p3b_last, p3b_sat;
  logic t3_valid, t3_first, t3_last, t3_sat;
  logic p4a_valid, p4a_first, p4a_last, p4a_sat;
  logic p4b_valid, p4b_first, p4b_last, p4b_sat;
  logic t4_valid, t4_first, t4_last, t4_sat;
  logic p5a_valid, p5a_first, p5a_last, p5a_sat;
  logic p5b_valid, p5b_first, p5b_last, p5b_sat;
  mask_t p1a_mask, p1b_mask, t1_mask, p2_mask_q, p2a_mask, p2b_mask, t2_mask;
  mask_t p3a_mask, p3b_mask, t3_mask, p4a_mask, p4b_mask, t4_mask, p5a_mask, p5b_mask;
  cplx_t p1a_data, p1b_data, t1_data, p2_data_q, p2a_data, p2b_data, t2_data;
  cplx_t p3a_data, p3b_data, t3_data, p4a_data, p4b_data, t4_data, p5a_data, p5b_data;

  logic [PointW-1:0] position_q;
  logic [PointW-1:0] position;
  logic out_short_q;
  logic frame_short;
  logic [PointW-1:0] reversed;

  // frame attributes
  assign shift = in_first ? in_shift : shift_q;
  assign short_frame = in_first ? in_short : short_q;
  assign exponent = exp_t'(in_halvings) - exp_t'(in_shift);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_q <= '0;
      short_q <= 1'b0;
    end else if (in_valid && in_first) begin
      shift_q <= in_shift;
      short_q <= in_short;
    end
  end

  assign attr_push = in_valid && in_first;

  ykp_fft_fifo #(
      .Depth(AttrDepth),
      .Width(AttrW)
  ) u_attr (
      .clk  (clk),
      .rst_n(rst_n),
      .push (attr_push),
      .wdata({in_short, exponent}),
      .pop  (attr_pop),
      .rdata(attr_head),
      .empty(attr_empty),
      .full (attr_full)
  );

  // last sample of the frame
  assign in_index = in_first ? '0 : in_count_q;
  assign in_last = short_frame ? (in_index == PointW'(FftShort - 1))
                               : (in_index == PointW'(FftLong - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) in_count_q <= '0;
    else if (in_valid) in_count_q <= in_index + 1'b1;
  end

  // normalization
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_q <= 1'b0;
      norm_first_q <= 1'b0;
      norm_last_q  <= 1'b0;
      norm_short_q <= 1'b0;
      norm_mask_q  <= '0;
    end else begin
      norm_valid_q <= in_valid;
      norm_first_q <= in_valid && in_first;
      norm_last_q  <= in_valid && in_last;
      norm_short_q <= short_frame;
      if (in_valid && in_first) norm_mask_q <= stage_mask(in_halvings, in_short);
    end
  end

  always_ff @(posedge clk) begin
    norm_data_q.i <= scale(in_data.i, shift);
    norm_data_q.q <= scale(in_data.q, shift);
  end

  // long samples not yet past the first pair, so a short frame can skip it
  always_ff @(posedge clk) begin
    if (!rst_n) long_count_q <= '0;
    else
      long_count_q <= long_count_q + LongCountW'(in_valid && !short_frame) - LongCountW'(t1_valid);
  end

  assign long_idle = (long_count_q == '0);

  // pair 1, long frames only
  ykp_fft_bf #(
      .Delay (512),
      .Rotate(1'b0),
      .MaskW (MaskW)
  ) u_bf1a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(norm_valid_q && !norm_short_q),
      .in_first(norm_first_q),
      .in_last(norm_last_q),
      .in_sat(1'b0),
      .in_mask(norm_mask_q),
      .in_data(norm_data_q),
      .out_valid(p1a_valid),
      .out_first(p1a_first),
      .out_last(p1a_last),
      .out_sat(p1a_sat),
      .out_mask(p1a_mask),
      .out_data(p1a_data)
  );

  ykp_fft_bf #(
      .Delay (256),
      .Rotate(1'b1),
      .MaskW (MaskW)
  ) u_bf1b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p1a_valid),
      .in_first(p1a_first),
      .in_last(p1a_last),
      .in_sat(p1a_sat),
      .in_mask(p1a_mask),
      .in_data(p1a_data),
      .out_valid(p1b_valid),
      .out_first(p1b_first),
      .out_last(p1b_last),
      .out_sat(p1b_sat),
      .out_mask(p1b_mask),
      .out_data(p1b_data)
  );

  ykp_fft_twiddle #(
      .SpanLog2(10),
      .MaskW   (MaskW)
  ) u_tw1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p1b_valid),
      .in_first(p1b_first),
      .in_last(p1b_last),
      .in_sat(p1b_sat),
      .in_mask(p1b_mask),
      .in_data(p1b_data),
      .out_valid(t1_valid),
      .out_first(t1_first),
      .out_last(t1_last),
      .out_sat(t1_sat),
      .out_mask(t1_mask),
      .out_data(t1_data)
  );

  // entry of pair 2: long frames from pair 1, short frames directly
  logic short_entry;
  assign short_entry = norm_valid_q && norm_short_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
      p2_first_q <= 1'b0;
      p2_last_q  <= 1'b0;
      p2_sat_q   <= 1'b0;
      p2_mask_q  <= '0;
    end else begin
      p2_valid_q <= t1_valid || short_entry;
      p2_first_q <= t1_first || (short_entry && norm_first_q);
      p2_last_q  <= t1_last || (short_entry && norm_last_q);
      p2_sat_q   <= t1_last && t1_sat;
      if (short_entry && norm_first_q) p2_mask_q <= norm_mask_q >> 2;
      else if (t1_first) p2_mask_q <= t1_mask;
    end
  end

  always_ff @(posedge clk) begin
    p2_data_q <= short_entry ? norm_data_q : t1_data;
  end

  // pair 2
  ykp_fft_bf #(
      .Delay (128),
      .Rotate(1'b0),
      .MaskW (MaskW)
  ) u_bf2a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p2_valid_q),
      .in_first(p2_first_q),
      .in_last(p2_last_q),
      .in_sat(p2_sat_q),
      .in_mask(p2_mask_q),
      .in_data(p2_data_q),
      .out_valid(p2a_valid),
      .out_first(p2a_first),
      .out_last(p2a_last),
      .out_sat(p2a_sat),
      .out_mask(p2a_mask),
      .out_data(p2a_data)
  );

  ykp_fft_bf #(
      .Delay (64),
      .Rotate(1'b1),
      .MaskW (MaskW)
  ) u_bf2b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p2a_valid),
      .in_first(p2a_first),
      .in_last(p2a_last),
      .in_sat(p2a_sat),
      .in_mask(p2a_mask),
      .in_data(p2a_data),
      .out_valid(p2b_valid),
      .out_first(p2b_first),
      .out_last(p2b_last),
      .out_sat(p2b_sat),
      .out_mask(p2b_mask),
      .out_data(p2b_data)
  );

  ykp_fft_twiddle #(
      .SpanLog2(8),
      .MaskW   (MaskW)
  ) u_tw2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p2b_valid),
      .in_first(p2b_first),
      .in_last(p2b_last),
      .in_sat(p2b_sat),
      .in_mask(p2b_mask),
      .in_data(p2b_data),
      .out_valid(t2_valid),
      .out_first(t2_first),
      .out_last(t2_last),
      .out_sat(t2_sat),
      .out_mask(t2_mask),
      .out_data(t2_data)
  );

  // pair 3
  ykp_fft_bf #(
      .Delay (32),
      .Rotate(1'b0),
      .MaskW (MaskW)
  ) u_bf3a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(t2_valid),
      .in_first(t2_first),
      .in_last(t2_last),
      .in_sat(t2_sat),
      .in_mask(t2_mask),
      .in_data(t2_data),
      .out_valid(p3a_valid),
      .out_first(p3a_first),
      .out_last(p3a_last),
      .out_sat(p3a_sat),
      .out_mask(p3a_mask),
      .out_data(p3a_data)
  );

  ykp_fft_bf #(
      .Delay (16),
      .Rotate(1'b1),
      .MaskW (MaskW)
  ) u_bf3b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p3a_valid),
      .in_first(p3a_first),
      .in_last(p3a_last),
      .in_sat(p3a_sat),
      .in_mask(p3a_mask),
      .in_data(p3a_data),
      .out_valid(p3b_valid),
      .out_first(p3b_first),
      .out_last(p3b_last),
      .out_sat(p3b_sat),
      .out_mask(p3b_mask),
      .out_data(p3b_data)
  );

  ykp_fft_twiddle #(
      .SpanLog2(6),
      .MaskW   (MaskW)
  ) u_tw3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p3b_valid),
      .in_first(p3b_first),
      .in_last(p3b_last),
      .in_sat(p3b_sat),
      .in_mask(p3b_mask),
      .in_data(p3b_data),
      .out_valid(t3_valid),
      .out_first(t3_first),
      .out_last(t3_last),
      .out_sat(t3_sat),
      .out_mask(t3_mask),
      .out_data(t3_data)
  );

  // pair 4
  ykp_fft_bf #(
      .Delay (8),
      .Rotate(1'b0),
      .MaskW (MaskW)
  ) u_bf4a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(t3_valid),
      .in_first(t3_first),
      .in_last(t3_last),
      .in_sat(t3_sat),
      .in_mask(t3_mask),
      .in_data(t3_data),
      .out_valid(p4a_valid),
      .out_first(p4a_first),
      .out_last(p4a_last),
      .out_sat(p4a_sat),
      .out_mask(p4a_mask),
      .out_data(p4a_data)
  );

  ykp_fft_bf #(
      .Delay (4),
      .Rotate(1'b1),
      .MaskW (MaskW)
  ) u_bf4b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p4a_valid),
      .in_first(p4a_first),
      .in_last(p4a_last),
      .in_sat(p4a_sat),
      .in_mask(p4a_mask),
      .in_data(p4a_data),
      .out_valid(p4b_valid),
      .out_first(p4b_first),
      .out_last(p4b_last),
      .out_sat(p4b_sat),
      .out_mask(p4b_mask),
      .out_data(p4b_data)
  );

  ykp_fft_twiddle #(
      .SpanLog2(4),
      .MaskW   (MaskW)
  ) u_tw4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p4b_valid),
      .in_first(p4b_first),
      .in_last(p4b_last),
      .in_sat(p4b_sat),
      .in_mask(p4b_mask),
      .in_data(p4b_data),
      .out_valid(t4_valid),
      .out_first(t4_first),
      .out_last(t4_last),
      .out_sat(t4_sat),
      .out_mask(t4_mask),
      .out_data(t4_data)
  );

  // pair 5, no twiddle after it
  ykp_fft_bf #(
      .Delay (2),
      .Rotate(1'b0),
      .MaskW (MaskW)
  ) u_bf5a (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(t4_valid),
      .in_first(t4_first),
      .in_last(t4_last),
      .in_sat(t4_sat),
      .in_mask(t4_mask),
      .in_data(t4_data),
      .out_valid(p5a_valid),
      .out_first(p5a_first),
      .out_last(p5a_last),
      .out_sat(p5a_sat),
      .out_mask(p5a_mask),
      .out_data(p5a_data)
  );

  ykp_fft_bf #(
      .Delay (1),
      .Rotate(1'b1),
      .MaskW (MaskW)
  ) u_bf5b (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p5a_valid),
      .in_first(p5a_first),
      .in_last(p5a_last),
      .in_sat(p5a_sat),
      .in_mask(p5a_mask),
      .in_data(p5a_data),
      .out_valid(p5b_valid),
      .out_first(p5b_first),
      .out_last(p5b_last),
      .out_sat(p5b_sat),
      .out_mask(p5b_mask),
      .out_data(p5b_data)
  );

  // bit-reversed position to bin
  assign attr_pop = p5b_valid && p5b_first;
  assign frame_short = p5b_first ? attr_head[AttrW-1] : out_short_q;
  assign position = p5b_first ? '0 : position_q;

  always_comb begin
    for (int b = 0; b < PointW; b++) reversed[b] = position[PointW-1-b];
    if (frame_short) reversed = reversed >> (LongLog2 - ShortLog2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= '0;
      out_short_q <= 1'b0;
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_saturated <= 1'b0;
      out_exponent <= '0;
    end else begin
      out_valid <= p5b_valid;
      out_first <= p5b_valid && p5b_first;
      out_saturated <= p5b_valid && p5b_last && p5b_sat;
      if (p5b_valid) position_q <= position + 1'b1;
      if (attr_pop) begin
        out_short_q  <= attr_head[AttrW-1];
        out_exponent <= attr_head[ExpW-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_bin  <= reversed;
    out_data <= p5b_data;
  end

  logic unused_stage_flags;
  assign unused_stage_flags = ^{attr_full, attr_empty, p5b_mask};

endmodule
