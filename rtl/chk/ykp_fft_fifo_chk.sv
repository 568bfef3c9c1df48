module ykp_fft_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (!(push && full && !pop));
  a_no_underflow :
  assert property (!(pop && empty));

endmodule

bind ykp_fft_fifo ykp_fft_fifo_chk u_chk (.*);
