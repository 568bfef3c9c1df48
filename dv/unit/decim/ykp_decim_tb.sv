module ykp_decim_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_pkg::*;

  localparam int unsigned MaxLines = 400000;
  localparam int unsigned MaxOutputs = 40000;
  localparam int unsigned BaseLong = 32;
  localparam int unsigned BaseShort = 27;
  localparam int unsigned StepLong = 12;
  localparam int unsigned StepShort = 7;
  localparam int unsigned Spread = 2;
  localparam int unsigned Lanes = 2;
  // lane 1 repeats lane 0 this many cycles later, with the contexts swapped
  localparam int unsigned Lag = 3;

  logic clk;
  logic rst_n;
  logic [Lanes-1:0] in_valid;
  logic [Lanes-1:0] in_ctx;
  logic [Lanes-1:0] in_first;
  logic [Lanes-1:0] in_short;
  cplx_t [Lanes-1:0] in_data;
  logic [Lanes-1:0] out_valid;
  logic out_ctx;
  logic out_first;
  cplx_t out_data;

  ykp_decim u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ctx   (in_ctx),
      .in_first (in_first),
      .in_short (in_short),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ctx  (out_ctx),
      .out_first(out_first),
      .out_data (out_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // one line per cycle
  int unsigned line_count;
  logic [5:0] line_ctrl[MaxLines];
  logic [31:0] line_data[MaxLines];

  // expected outputs in the order of their completing inputs
  int unsigned output_count;
  bit want_ctx[MaxOutputs];
  bit want_first[MaxOutputs];
  logic [31:0] want_data[MaxOutputs];
  int unsigned want_line[MaxOutputs];
  bit want_short[MaxOutputs];

  // per output and lane once its completing input has been driven
  longint unsigned done_tick[Lanes][MaxOutputs];
  int unsigned bound[Lanes][MaxOutputs];
  bit exact[Lanes][MaxOutputs];
  bit completed[Lanes][MaxOutputs];

  // outputs completed and not yet seen, per lane and context in order, and their added delay
  int unsigned pending[Lanes][2][$];
  int unsigned pending_count;
  int unsigned pending_delay;

  longint unsigned tick;
  longint unsigned latency_low[2];
  longint unsigned latency_high[2];
  int unsigned late_outputs;
  int unsigned data_errors;
  int unsigned exact_checks;
  int unsigned passed;
  int unsigned failed;
  int unsigned printed;

  function automatic int unsigned step_of(int unsigned index);
    return want_short[index] ? StepShort : StepLong;
  endfunction

  task automatic load_vectors();
    string items_path;
    string bins_path;
    int fd;
    int code;
    if (!$value$plusargs("items=%s", items_path)) items_path = "items.txt";
    if (!$value$plusargs("bins=%s", bins_path)) bins_path = "bins.hex";
    fd = $fopen(items_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", items_path);
    code = $fscanf(fd, "%d", line_count);
    if (code != 1 || line_count > MaxLines) $fatal(1, "bad line count");
    for (int unsigned l = 0; l < line_count; l++) begin
      int unsigned reset_flag, valid, ctx, first, short_flag;
      code =
          $fscanf(fd, "%d %d %d %d %d %h", reset_flag, valid, ctx, first, short_flag, line_data[l]);
      if (code != 6) $fatal(1, "bad input line %0d", l);
      line_ctrl[l] = {1'b0, reset_flag[0], valid[0], ctx[0], first[0], short_flag[0]};
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    code = $fscanf(fd, "%d", output_count);
    if (code != 1 || output_count > MaxOutputs) $fatal(1, "bad expected count");
    for (int unsigned e = 0; e < output_count; e++) begin
      int unsigned ctx, first, due, short_flag;
      code = $fscanf(fd, "%d %d %h %d %d", ctx, first, want_data[e], due, short_flag);
      if (code != 5) $fatal(1, "bad expected line %0d", e);
      want_ctx[e] = ctx[0];
      want_first[e] = first[0];
      want_line[e] = due;
      want_short[e] = short_flag[0];
      completed[0][e] = 1'b0;
      completed[1][e] = 1'b0;
    end
    $fclose(fd);
  endtask

  always @(posedge clk) tick <= tick + 1;

  // output monitor
  always @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (rst_n && out_valid[lane]) begin
        int unsigned ctx;
        ctx = out_ctx;
        if (pending[lane][ctx].size() == 0) begin
          failed++;
          if (printed < 20) begin
            $error("tick %0d: unexpected output of lane %0d context %0d", tick, lane, ctx);
            printed++;
          end
        end else begin
          int unsigned index;
          longint unsigned latency;
          int unsigned base;
          bit ok;
          bit in_time;
          index = pending[lane][ctx].pop_front();
          pending_count--;
          pending_delay -= step_of(index);
          latency = tick - done_tick[lane][index];
          base = want_short[index] ? BaseShort : BaseLong;
          ok = out_first == want_first[index] && out_data === want_data[index];
          if (!ok) data_errors++;
          if (latency < latency_low[want_short[index]]) latency_low[want_short[index]] = latency;
          if (latency > latency_high[want_short[index]]) latency_high[want_short[index]] = latency;
          in_time = latency >= base && latency <= bound[lane][index];
          if (exact[lane][index]) exact_checks++;
          if (!in_time) late_outputs++;
          if (ok && in_time) passed++;
          else begin
            failed++;
            if (printed < 20) begin
              $error("tick %0d lane %0d context %0d: first %0b data %h after %0d cycles", tick,
                     lane, ctx, out_first, out_data, latency);
              $display("  expected first %0b data %h after %0d to %0d cycles", want_first[index],
                       want_data[index], base, bound[lane][index]);
              printed++;
            end
          end
        end
      end
    end
  end

  // an input that completes outputs: their delay bound follows from the outputs still ahead
  task automatic complete_outputs(int unsigned lane, int unsigned line, ref int unsigned next);
    while (next < output_count && want_line[next] == line) begin
      done_tick[lane][next] = tick;
      // the lanes take turns, so a later output of the other lane can go first once for this
      // output and once for every output of its own lane ahead of it
      bound[lane][next] = (want_short[next] ? BaseShort : BaseLong) + Spread + pending_delay +
          (pending[lane][0].size() + pending[lane][1].size() + 1) * StepLong;
      exact[lane][next] = pending_count == 0;
      completed[lane][next] = 1'b1;
      pending[lane][want_ctx[next]^lane].push_back(next);
      pending_count++;
      pending_delay += step_of(next);
      next++;
    end
  endtask

  // outputs completed before a reset must have come out, unless still within their bound
  task automatic reset_pending();
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        while (pending[lane][ctx].size() != 0) begin
          int unsigned index;
          index = pending[lane][ctx].pop_front();
          if (tick - done_tick[lane][index] > bound[lane][index]) begin
            failed++;
            if (printed < 20) begin
              $error("lane %0d context %0d: output completed at tick %0d missing at reset", lane,
                     ctx, done_tick[lane][index]);
              printed++;
            end
          end
        end
      end
    end
    pending_count = 0;
    pending_delay = 0;
  endtask

  initial begin
    int unsigned next;
    int unsigned next_lagged;
    passed = 0;
    failed = 0;
    printed = 0;
    tick = 0;
    late_outputs = 0;
    data_errors = 0;
    exact_checks = 0;
    pending_count = 0;
    pending_delay = 0;
    latency_low = '{1000, 1000};
    latency_high = '{0, 0};
    load_vectors();
    in_valid = '0;
    in_ctx = '0;
    in_first = '0;
    in_short = '0;
    in_data = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    next = 0;
    next_lagged = 0;
    for (int unsigned l = 0; l < line_count + Lag; l++) begin
      int unsigned lagged;
      if (l < line_count) begin
        if (line_ctrl[l][4] && rst_n) reset_pending();
        rst_n = !line_ctrl[l][4];
        in_valid[0] = line_ctrl[l][3];
        in_ctx[0] = line_ctrl[l][2];
        in_first[0] = line_ctrl[l][1];
        in_short[0] = line_ctrl[l][0];
        in_data[0] = line_data[l];
        complete_outputs(0, l, next);
      end else begin
        in_valid[0] = 1'b0;
      end
      in_valid[1] = 1'b0;
      if (l >= Lag) begin
        lagged = l - Lag;
        in_valid[1] = line_ctrl[lagged][3];
        in_ctx[1] = !line_ctrl[lagged][2];
        in_first[1] = line_ctrl[lagged][1];
        in_short[1] = line_ctrl[lagged][0];
        in_data[1] = line_data[lagged];
        complete_outputs(1, lagged, next_lagged);
      end
      @(negedge clk);
    end
    in_valid = '0;
    repeat (200) @(negedge clk);
    if (pending_count != 0) begin
      failed += pending_count;
      $error("%0d outputs never came", pending_count);
    end
    for (int unsigned e = 0; e < output_count; e++) begin
      if (!completed[0][e] || !completed[1][e]) begin
        failed++;
        $error("output %0d never completed by its input", e);
        break;
      end
    end
    $display("decim: %0d input cycles, latency %0d to %0d (ratio 24) and %0d to %0d (ratio 16)",
             line_count, latency_low[0], latency_high[0], latency_low[1], latency_high[1]);
    $display(
        "decim: %0d outputs with nothing ahead, %0d outside their delay bound, %0d with wrong data",
        exact_checks, late_outputs, data_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decim test failed");
    $finish;
  end
endmodule
