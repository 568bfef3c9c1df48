module ykp_fft_bf_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic second,
    input logic drain_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a sum and a drained difference never compete for the output
  a_no_collision :
  assert property (!(in_valid && second && drain_q));

endmodule

bind ykp_fft_bf ykp_fft_bf_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .second(second),
    .drain_q(drain_q != '0)
);
