module ykp_ifft2 #(
    parameter int unsigned InW   = 18,
    parameter int unsigned DataW = 20
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic [1:0][InW-1:0] in_i,
    input logic [1:0][InW-1:0] in_q,
    output logic out_valid,
    output logic out_first,
    output logic out_short,
    output logic [1:0][DataW-1:0] out_i,
    output logic [1:0][DataW-1:0] out_q
);

  localparam int unsigned TwiddleLat = 5;

  // first radix-2 stage across the two inputs
  logic signed [DataW-1:0] low_i;
  logic signed [DataW-1:0] low_q;
  logic signed [DataW-1:0] high_i;
  logic signed [DataW-1:0] high_q;
  logic cross_valid_q;
  logic cross_first_q;
  logic cross_short_q;
  logic signed [DataW-1:0] sum_i_q;
  logic signed [DataW-1:0] sum_q_q;
  logic signed [DataW-1:0] diff_i_q;
  logic signed [DataW-1:0] diff_q_q;

  assign low_i  = DataW'($signed(in_i[0]));
  assign low_q  = DataW'($signed(in_q[0]));
  assign high_i = DataW'($signed(in_i[1]));
  assign high_q = DataW'($signed(in_q[1]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_valid_q <= 1'b0;
      cross_first_q <= 1'b0;
      cross_short_q <= 1'b0;
    end else begin
      cross_valid_q <= in_valid;
      cross_first_q <= in_valid & in_first;
      cross_short_q <= in_short;
    end
  end

  always_ff @(posedge clk) begin
    sum_i_q  <= low_i + high_i;
    sum_q_q  <= low_q + high_q;
    diff_i_q <= low_i - high_i;
    diff_q_q <= low_q - high_q;
  end

  // even outputs: sum delayed to match the twiddle
  logic signed [TwiddleLat-1:0][DataW-1:0] even_i_q;
  logic signed [TwiddleLat-1:0][DataW-1:0] even_q_q;
  logic [TwiddleLat-1:0] even_valid_q;
  logic [TwiddleLat-1:0] even_first_q;
  logic [TwiddleLat-1:0] even_short_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      even_valid_q <= '0;
      even_first_q <= '0;
      even_short_q <= '0;
    end else begin
      even_valid_q <= {even_valid_q[TwiddleLat-2:0], cross_valid_q};
      even_first_q <= {even_first_q[TwiddleLat-2:0], cross_first_q};
      even_short_q <= {even_short_q[TwiddleLat-2:0], cross_short_q};
    end
  end

  always_ff @(posedge clk) begin
    even_i_q <= {even_i_q[TwiddleLat-2:0], sum_i_q};
    even_q_q <= {even_q_q[TwiddleLat-2:0], sum_q_q};
  end

  // odd outputs: difference turned by W_M^t
  logic odd_valid;
  logic odd_first;
  logic odd_short;
  logic signed [DataW-1:0] odd_i;
  logic signed [DataW-1:0] odd_q;

  // look-ahead tags of the cross twiddle, which the paths do not take
  logic [2:0] cross_next;
  logic unused_cross_next;

  assign unused_cross_next = ^cross_next;

  ykp_ifft2_twiddle #(
      .DataW(DataW),
      .Cross(1'b1),
      .PairDelay(4),
      .BypassShort(1'b0)
  ) u_cross_twiddle (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cross_valid_q),
      .in_first(cross_first_q),
      .in_short(cross_short_q),
      .in_i(diff_i_q),
      .in_q(diff_q_q),
      .next_valid(cross_next[0]),
      .next_first(cross_next[1]),
      .next_short(cross_next[2]),
      .out_valid(odd_valid),
      .out_first(odd_first),
      .out_short(odd_short),
      .out_i(odd_i),
      .out_q(odd_q)
  );

  // two half-size transforms
  logic [1:0] path_valid;
  logic [1:0] path_first;
  logic [1:0] path_short;
  logic signed [DataW-1:0] path_even_i;
  logic signed [DataW-1:0] path_even_q;
  logic signed [DataW-1:0] path_odd_i;
  logic signed [DataW-1:0] path_odd_q;

  ykp_ifft2_path #(
      .DataW(DataW)
  ) u_even (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(even_valid_q[TwiddleLat-1]),
      .in_first(even_first_q[TwiddleLat-1]),
      .in_short(even_short_q[TwiddleLat-1]),
      .in_i($signed(even_i_q[TwiddleLat-1])),
      .in_q($signed(even_q_q[TwiddleLat-1])),
      .out_valid(path_valid[0]),
      .out_first(path_first[0]),
      .out_short(path_short[0]),
      .out_i(path_even_i),
      .out_q(path_even_q)
  );

  ykp_ifft2_path #(
      .DataW(DataW)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(odd_valid),
      .in_first(odd_first),
      .in_short(odd_short),
      .in_i(odd_i),
      .in_q(odd_q),
      .out_valid(path_valid[1]),
      .out_first(path_first[1]),
      .out_short(path_short[1]),
      .out_i(path_odd_i),
      .out_q(path_odd_q)
  );

  assign out_valid = path_valid[0];
  assign out_first = path_first[0];
  assign out_short = path_short[0];
  assign out_i = {path_odd_i, path_even_i};
  assign out_q = {path_odd_q, path_even_q};

  // both paths carry the same tags
  logic unused_tags;
  assign unused_tags = ^{path_valid[1], path_first[1], path_short[1]};

endmodule
