// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_watchdog (
    input logic            clk,
    input longint unsigned cycle
);

  import ykp_tb_pkg::*;

  bit              armed;
  bit              fired;
  longint unsigned deadline;
  longint unsigned hard_limit;
  string           purpose;

  initial begin
    armed = 0;
    fired = 0;
    deadline = 0;
    hard_limit = 64'd50_000_000;
    purpose = "";
  end

  function automatic void arm(longint unsigned cycles, string what);
    armed = 1;
    fired = 0;
    deadline = cycle + cycles;
    purpose = what;
  endfunction

  function automatic void disarm();
    armed = 0;
  endfunction

  always @(posedge clk) begin
    if (armed && !fired && cycle >= deadline) begin
      fired = 1;
      armed = 0;
      check_fail($sformatf("watchdog: %s not done by cycle %0d", purpose, deadline));
    end
    // stops a bench that hangs outside any armed wait
    if (cycle >= hard_limit) begin
      check_fail($sformatf("watchdog: simulation reached %0d cycles", hard_limit));
      $display("%0d passed, %0d failed", passed_count, failed_count);
      $finish;
    end
  end

endmodule
