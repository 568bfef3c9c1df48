module ykp_fft_bf_chk
  import ykp_pkg::*;
#(
    parameter int unsigned Delay = 512,
    parameter bit Rotate = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic front_valid,
    input logic front_last,
    input logic front_sat,
    input logic [PointW-1:0] count_q,
    input logic second,
    input logic drain_q,
    input logic sat_now,
    input cplx_t sum,
    input cplx_t diff,
    input logic out_last,
    input logic out_sat
);

  localparam int unsigned DelayLog2 = (Delay > 1) ? $clog2(Delay) : 0;
  localparam int unsigned RunW = DelayLog2 + (Rotate ? 2 : 1);

  logic seen_q;
  logic marked_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a sum and a drained difference never compete for the output
  a_no_collision :
  assert property (!(front_valid && second && drain_q));

  // run control ignores in_first, so a frame must start on a run boundary
  a_first_aligned :
  assert property (in_valid && in_first |-> count_q[RunW-1:0] == '0);

  logic unused_count;
  assign unused_count = ^count_q;

  // every saturation of a frame reaches the mark on its last output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q   <= 1'b0;
      marked_q <= 1'b0;
    end else if (front_valid && front_last) begin
      seen_q   <= 1'b0;
      marked_q <= seen_q || sat_now || front_sat;
    end else if (sat_now) begin
      seen_q <= 1'b1;
    end
  end

  function automatic logic at_rail(input logic signed [SampleW-1:0] value);
    return value == {1'b0, {(SampleW - 1) {1'b1}}} || value == {1'b1, {(SampleW - 1) {1'b0}}};
  endfunction

  a_sat_clamped :
  assert property (sat_now |-> at_rail(
      sum.i
  ) || at_rail(
      sum.q
  ) || at_rail(
      diff.i
  ) || at_rail(
      diff.q
  ));
  a_sat_marked :
  assert property (out_last |-> out_sat == marked_q);

endmodule

bind ykp_fft_bf ykp_fft_bf_chk #(
    .Delay (Delay),
    .Rotate(Rotate)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_first(in_first),
    .front_valid(front_valid),
    .front_last(front_last),
    .front_sat(front_sat),
    .count_q(count_q),
    .second(second),
    .drain_q(drain_q != '0),
    .sat_now(sat_now),
    .sum(sum),
    .diff(diff),
    .out_last(out_last),
    .out_sat(out_sat)
);
