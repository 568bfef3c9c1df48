module ykp_fft_bf
  import ykp_pkg::*;
#(
    parameter int unsigned Delay = 512,
    parameter bit Rotate = 1'b0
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

  localparam int unsigned DelayLog2 = (Delay > 1) ? $clog2(Delay) : 0;
  localparam int unsigned DrainW = DelayLog2 + 1;
  localparam int unsigned SumW = SampleW + 1;

  typedef logic signed [SumW-1:0] sum_t;

  // (a + b) / 2 or (a - b) / 2, rounded half away from zero
  function automatic logic signed [SampleW-1:0] half_sum(
      input logic signed [SampleW-1:0] a, input logic signed [SampleW-1:0] b, input logic subtract);
    sum_t sum_floor;
    sum_t sum_up;
    sum_floor = subtract ? (sum_t'(a) - sum_t'(b)) : (sum_t'(a) + sum_t'(b));
    sum_up = subtract ? (sum_t'(a) - sum_t'(b) + sum_t'(1)) : (sum_t'(a) + sum_t'(b) + sum_t'(1));
    if (sum_floor[SumW-1]) half_sum = SampleW'(sum_floor >>> 1);
    else half_sum = SampleW'(sum_up >>> 1);
  endfunction

  logic [PointW-1:0] count_q;
  logic [PointW-1:0] index;
  logic second;
  logic rotate;
  logic last_of_run;
  logic [DrainW-1:0] drain_q;
  logic [DrainW:0] recent_q;
  logic active;

  cplx_t delayed;
  cplx_t feedback;
  cplx_t sum;
  cplx_t diff;
  logic signed [SampleW-1:0] other_i;
  logic signed [SampleW-1:0] other_q;

  // input position in the frame
  assign index  = in_first ? '0 : count_q;
  assign second = index[DelayLog2];
  if (Rotate) begin : g_rotate
    assign rotate = index[DelayLog2+1] & second;
  end else begin : g_plain
    assign rotate = 1'b0;
  end
  if (Delay > 1) begin : g_run_end
    assign last_of_run = second & (&index[DelayLog2-1:0]);
  end else begin : g_run_single
    assign last_of_run = second;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= index + 1'b1;
  end

  // butterfly, with the input turned by -j where rotate is set
  assign other_i = rotate ? in_data.q : in_data.i;
  assign other_q = rotate ? in_data.i : in_data.q;
  assign sum.i = half_sum(delayed.i, other_i, 1'b0);
  assign sum.q = half_sum(delayed.q, other_q, rotate);
  assign diff.i = half_sum(delayed.i, other_i, 1'b1);
  assign diff.q = half_sum(delayed.q, other_q, !rotate);

  assign feedback = (in_valid && second) ? diff : in_data;

  // the delay line only needs to run within two delays of an input
  always_ff @(posedge clk) begin
    if (!rst_n) recent_q <= '0;
    else if (in_valid) recent_q <= (DrainW + 1)'(2 * Delay);
    else if (recent_q != '0) recent_q <= recent_q - 1'b1;
  end

  assign active = in_valid || (recent_q != '0);

  ykp_fft_delay #(
      .Delay(Delay),
      .Width(CplxW)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .in_data(feedback),
      .out_data(delayed)
  );

  // differences leave the delay line in the cycles after each second run
  always_ff @(posedge clk) begin
    if (!rst_n) drain_q <= '0;
    else if (in_valid && last_of_run) drain_q <= DrainW'(Delay);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
    end else begin
      out_valid <= (in_valid && second) || (drain_q != '0);
      out_first <= in_valid && (index == PointW'(Delay));
    end
  end

  always_ff @(posedge clk) begin
    out_data <= (in_valid && second) ? sum : delayed;
  end

endmodule
