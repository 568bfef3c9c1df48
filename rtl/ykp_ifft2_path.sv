module ykp_ifft2_path #(
    parameter int unsigned DataW = 20
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [DataW-1:0] in_i,
    input logic signed [DataW-1:0] in_q,
    output logic out_valid,
    output logic out_first,
    output logic out_short,
    output logic signed [DataW-1:0] out_i,
    output logic signed [DataW-1:0] out_q
);

  localparam int unsigned Steps = 13;

  logic [Steps:0] valid;
  logic [Steps:0] first;
  logic [Steps:0] short_seq;
  logic signed [Steps:0][DataW-1:0] data_i;
  logic signed [Steps:0][DataW-1:0] data_q;

  // tags of the next output of each stage, a cycle ahead; the path input has none
  logic [Steps:0] next_valid;
  logic [Steps:0] next_first;
  logic [Steps:0] next_short;

  assign next_valid[0] = 1'b0;
  assign next_first[0] = 1'b0;
  assign next_short[0] = 1'b0;

  assign valid[0] = in_valid;
  assign first[0] = in_first;
  assign short_seq[0] = in_short;
  assign data_i[0] = in_i;
  assign data_q[0] = in_q;

  // radix-2^2 pair of 256 and 128, bypassed for 256 points
  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(256),
      .Rotate(1'b0),
      .BypassShort(1'b1),
      .ScaleLong(1'b0),
      .ScaleShort(1'b0)
  ) u_s256 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[0]),
      .in_first(first[0]),
      .in_short(short_seq[0]),
      .in_i(data_i[0]),
      .in_q(data_q[0]),
      .early_valid(next_valid[0]),
      .early_first(next_first[0]),
      .early_short(next_short[0]),
      .next_valid(next_valid[1]),
      .next_first(next_first[1]),
      .next_short(next_short[1]),
      .out_valid(valid[1]),
      .out_first(first[1]),
      .out_short(short_seq[1]),
      .out_i(data_i[1]),
      .out_q(data_q[1])
  );

  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(128),
      .Rotate(1'b1),
      .BypassShort(1'b1),
      .ScaleLong(1'b0),
      .ScaleShort(1'b0),
      .EarlyControl(1'b1)
  ) u_s128 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[1]),
      .in_first(first[1]),
      .in_short(short_seq[1]),
      .in_i(data_i[1]),
      .in_q(data_q[1]),
      .early_valid(next_valid[1]),
      .early_first(next_first[1]),
      .early_short(next_short[1]),
      .next_valid(next_valid[2]),
      .next_first(next_first[2]),
      .next_short(next_short[2]),
      .out_valid(valid[2]),
      .out_first(first[2]),
      .out_short(short_seq[2]),
      .out_i(data_i[2]),
      .out_q(data_q[2])
  );

  ykp_ifft2_twiddle #(
      .DataW(DataW),
      .Cross(1'b0),
      .PairDelay(256),
      .BypassShort(1'b1)
  ) u_t256 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[2]),
      .in_first(first[2]),
      .in_short(short_seq[2]),
      .in_i(data_i[2]),
      .in_q(data_q[2]),
      .next_valid(next_valid[3]),
      .next_first(next_first[3]),
      .next_short(next_short[3]),
      .out_valid(valid[3]),
      .out_first(first[3]),
      .out_short(short_seq[3]),
      .out_i(data_i[3]),
      .out_q(data_q[3])
  );

  // pair of 64 and 32, scaled for 1,024 points only
  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(64),
      .Rotate(1'b0),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b0),
      .EarlyControl(1'b1)
  ) u_s64 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[3]),
      .in_first(first[3]),
      .in_short(short_seq[3]),
      .in_i(data_i[3]),
      .in_q(data_q[3]),
      .early_valid(next_valid[3]),
      .early_first(next_first[3]),
      .early_short(next_short[3]),
      .next_valid(next_valid[4]),
      .next_first(next_first[4]),
      .next_short(next_short[4]),
      .out_valid(valid[4]),
      .out_first(first[4]),
      .out_short(short_seq[4]),
      .out_i(data_i[4]),
      .out_q(data_q[4])
  );

  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(32),
      .Rotate(1'b1),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b0),
      .EarlyControl(1'b1)
  ) u_s32 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[4]),
      .in_first(first[4]),
      .in_short(short_seq[4]),
      .in_i(data_i[4]),
      .in_q(data_q[4]),
      .early_valid(next_valid[4]),
      .early_first(next_first[4]),
      .early_short(next_short[4]),
      .next_valid(next_valid[5]),
      .next_first(next_first[5]),
      .next_short(next_short[5]),
      .out_valid(valid[5]),
      .out_first(first[5]),
      .out_short(short_seq[5]),
      .out_i(data_i[5]),
      .out_q(data_q[5])
  );

  ykp_ifft2_twiddle #(
      .DataW(DataW),
      .Cross(1'b0),
      .PairDelay(64),
      .BypassShort(1'b0)
  ) u_t64 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[5]),
      .in_first(first[5]),
      .in_short(short_seq[5]),
      .in_i(data_i[5]),
      .in_q(data_q[5]),
      .next_valid(next_valid[6]),
      .next_first(next_first[6]),
      .next_short(next_short[6]),
      .out_valid(valid[6]),
      .out_first(first[6]),
      .out_short(short_seq[6]),
      .out_i(data_i[6]),
      .out_q(data_q[6])
  );

  // pair of 16 and 8
  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(16),
      .Rotate(1'b0),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b1),
      .EarlyControl(1'b1)
  ) u_s16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[6]),
      .in_first(first[6]),
      .in_short(short_seq[6]),
      .in_i(data_i[6]),
      .in_q(data_q[6]),
      .early_valid(next_valid[6]),
      .early_first(next_first[6]),
      .early_short(next_short[6]),
      .next_valid(next_valid[7]),
      .next_first(next_first[7]),
      .next_short(next_short[7]),
      .out_valid(valid[7]),
      .out_first(first[7]),
      .out_short(short_seq[7]),
      .out_i(data_i[7]),
      .out_q(data_q[7])
  );

  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(8),
      .Rotate(1'b1),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b1),
      .EarlyControl(1'b1)
  ) u_s8 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[7]),
      .in_first(first[7]),
      .in_short(short_seq[7]),
      .in_i(data_i[7]),
      .in_q(data_q[7]),
      .early_valid(next_valid[7]),
      .early_first(next_first[7]),
      .early_short(next_short[7]),
      .next_valid(next_valid[8]),
      .next_first(next_first[8]),
      .next_short(next_short[8]),
      .out_valid(valid[8]),
      .out_first(first[8]),
      .out_short(short_seq[8]),
      .out_i(data_i[8]),
      .out_q(data_q[8])
  );

  ykp_ifft2_twiddle #(
      .DataW(DataW),
      .Cross(1'b0),
      .PairDelay(16),
      .BypassShort(1'b0)
  ) u_t16 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[8]),
      .in_first(first[8]),
      .in_short(short_seq[8]),
      .in_i(data_i[8]),
      .in_q(data_q[8]),
      .next_valid(next_valid[9]),
      .next_first(next_first[9]),
      .next_short(next_short[9]),
      .out_valid(valid[9]),
      .out_first(first[9]),
      .out_short(short_seq[9]),
      .out_i(data_i[9]),
      .out_q(data_q[9])
  );

  // pair of 4 and 2
  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(4),
      .Rotate(1'b0),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b1),
      .EarlyControl(1'b1)
  ) u_s4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[9]),
      .in_first(first[9]),
      .in_short(short_seq[9]),
      .in_i(data_i[9]),
      .in_q(data_q[9]),
      .early_valid(next_valid[9]),
      .early_first(next_first[9]),
      .early_short(next_short[9]),
      .next_valid(next_valid[10]),
      .next_first(next_first[10]),
      .next_short(next_short[10]),
      .out_valid(valid[10]),
      .out_first(first[10]),
      .out_short(short_seq[10]),
      .out_i(data_i[10]),
      .out_q(data_q[10])
  );

  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(2),
      .Rotate(1'b1),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b1),
      .EarlyControl(1'b1)
  ) u_s2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[10]),
      .in_first(first[10]),
      .in_short(short_seq[10]),
      .in_i(data_i[10]),
      .in_q(data_q[10]),
      .early_valid(next_valid[10]),
      .early_first(next_first[10]),
      .early_short(next_short[10]),
      .next_valid(next_valid[11]),
      .next_first(next_first[11]),
      .next_short(next_short[11]),
      .out_valid(valid[11]),
      .out_first(first[11]),
      .out_short(short_seq[11]),
      .out_i(data_i[11]),
      .out_q(data_q[11])
  );

  ykp_ifft2_twiddle #(
      .DataW(DataW),
      .Cross(1'b0),
      .PairDelay(4),
      .BypassShort(1'b0)
  ) u_t4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[11]),
      .in_first(first[11]),
      .in_short(short_seq[11]),
      .in_i(data_i[11]),
      .in_q(data_q[11]),
      .next_valid(next_valid[12]),
      .next_first(next_first[12]),
      .next_short(next_short[12]),
      .out_valid(valid[12]),
      .out_first(first[12]),
      .out_short(short_seq[12]),
      .out_i(data_i[12]),
      .out_q(data_q[12])
  );

  // last radix-2 stage
  ykp_ifft2_sdf #(
      .DataW(DataW),
      .Delay(1),
      .Rotate(1'b0),
      .BypassShort(1'b0),
      .ScaleLong(1'b1),
      .ScaleShort(1'b1),
      .EarlyControl(1'b1)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid[12]),
      .in_first(first[12]),
      .in_short(short_seq[12]),
      .in_i(data_i[12]),
      .in_q(data_q[12]),
      .early_valid(next_valid[12]),
      .early_first(next_first[12]),
      .early_short(next_short[12]),
      .next_valid(next_valid[13]),
      .next_first(next_first[13]),
      .next_short(next_short[13]),
      .out_valid(valid[13]),
      .out_first(first[13]),
      .out_short(short_seq[13]),
      .out_i(data_i[13]),
      .out_q(data_q[13])
  );

  logic unused_next;
  assign unused_next = ^{next_valid[Steps], next_first[Steps], next_short[Steps]};

  assign out_valid = valid[Steps];
  assign out_first = first[Steps];
  assign out_short = short_seq[Steps];
  assign out_i = data_i[Steps];
  assign out_q = data_q[Steps];

endmodule
