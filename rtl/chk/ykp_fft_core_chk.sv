module ykp_fft_core_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [4:0] in_shift,
    input logic [3:0] in_halvings,
    input logic long_idle,
    input logic out_valid,
    input logic out_first,
    input logic [PointW-1:0] out_bin,
    input logic out_saturated
);

  logic [PointW:0] left_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // samples still owed by the frame at the input
  always_ff @(posedge clk) begin
    if (!rst_n) left_q <= '0;
    else if (in_valid && in_first)
      left_q <= (in_short ? (PointW + 1)'(FftShort - 1) : (PointW + 1)'(FftLong - 1));
    else if (in_valid && left_q != '0) left_q <= left_q - 1'b1;
  end

  a_frame_contiguous :
  assert property (left_q != '0 |-> in_valid && !in_first);
  a_frame_starts_first :
  assert property (in_valid && left_q == '0 |-> in_first);
  a_shift_range :
  assert property (in_valid && in_first |-> in_shift >= -5'sd1 && in_shift <= 5'sd14);
  a_halvings_range :
  assert property (in_valid && in_first |-> in_halvings <= (in_short ? 4'd8 : 4'd10));
  a_short_after_long :
  assert property (in_valid && in_first && in_short |-> long_idle);
  a_out_first_valid :
  assert property (out_first |-> out_valid);

  // the saturation mark comes only with the last bin, which is always bin M - 1
  a_saturated_last :
  assert property (out_saturated |-> out_valid && (out_bin == PointW'(FftLong - 1)
      || out_bin == PointW'(FftShort - 1)));
  c_saturated :
  cover property (out_saturated);

endmodule

bind ykp_fft_core ykp_fft_core_chk u_chk (.*);
