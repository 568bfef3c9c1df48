module ykp_fe_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (!(push && full && !pop && !clear));
  a_no_underflow :
  assert property (!(pop && empty));
  a_not_both :
  assert property (!(full && empty));

endmodule

bind ykp_fe_fifo ykp_fe_fifo_chk u_chk (.*);
