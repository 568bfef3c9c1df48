// Stands in for the bound performance monitor when the block is a netlist, which has none of the
// internal handshakes that the monitor watches. Every performance figure is refused, so only tests
// without PERF lines can run at gate level.
module ykp_gate_perf_mon (
    input logic clk
);

  localparam int unsigned Cells = ykp_tb_pkg::NumCells;

  typedef struct {
    int unsigned cell_id;
    logic [11:0] offset;
    longint unsigned value;
  } reg_check_t;

  bit enabled;
  reg_check_t reg_checks[$];
  longint unsigned expired_tokens[Cells];
  int unsigned reads_out[Cells];
  int unsigned writes_out[Cells];
  longint unsigned cycle;
  longint unsigned all_issued[Cells];
  longint unsigned all_issued_cycle[Cells];
  longint unsigned cap_done_count[Cells];
  longint unsigned cap_done_last[Cells];

  function automatic bit add_config(string text);
    $error("gate level: performance checks need the RTL (%s)", text);
    return 0;
  endfunction

  function automatic bit abort_ready(int c);
    $error("gate level: aborts in flight need the RTL (cell %0d)", c);
    return 0;
  endfunction

  function automatic bit fft_queued_behind(int c);
    $error("gate level: aborts by the transform's queue need the RTL (cell %0d)", c);
    return 0;
  endfunction

  function automatic bit fft_started(int c);
    $error("gate level: aborts by the transform's queue need the RTL (cell %0d)", c);
    return 0;
  endfunction

  function automatic void final_report();
  endfunction

endmodule

bind ykp_top ykp_gate_perf_mon u_perf_mon (.clk(clk));
