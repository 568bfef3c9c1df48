module ykp_ifft2_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_pkg::*;

  localparam int unsigned InW = 18;
  localparam int unsigned DataW = 20;
  localparam int unsigned MaxFrames = 64;
  localparam int unsigned MaxPairs = MaxFrames * FftLong / 2;
  localparam int unsigned Latency = 550;
  localparam int unsigned TimeoutCycles = 1000000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_first;
  logic in_short;
  logic [1:0][InW-1:0] in_i;
  logic [1:0][InW-1:0] in_q;
  logic out_valid;
  logic out_first;
  logic out_short;
  logic [1:0][DataW-1:0] out_i;
  logic [1:0][DataW-1:0] out_q;

  ykp_ifft2 #(
      .InW  (InW),
      .DataW(DataW)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_short (in_short),
      .in_i     (in_i),
      .in_q     (in_q),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_short(out_short),
      .out_i    (out_i),
      .out_q    (out_q)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors
  int unsigned frame_count;
  bit frame_short[MaxFrames];
  int unsigned frame_gap[MaxFrames];
  real frame_limit[MaxFrames];
  int unsigned frame_base[MaxFrames];
  int in_value[MaxPairs][4];
  int want[MaxPairs][4];
  real reference[MaxPairs][4];

  longint unsigned due_cycle[$];
  int unsigned due_frame[$];

  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned printed;
  int unsigned stray;

  function automatic int unsigned pairs_of(int unsigned frame);
    return frame_short[frame] ? FftShort / 2 : FftLong / 2;
  endfunction

  task automatic load_vectors();
    string items_path;
    string bins_path;
    int fd;
    int code;
    int unsigned base;
    if (!$value$plusargs("items=%s", items_path)) items_path = "items.txt";
    if (!$value$plusargs("bins=%s", bins_path)) bins_path = "bins.hex";
    fd = $fopen(items_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", items_path);
    code = $fscanf(fd, "%d", frame_count);
    if (code != 1 || frame_count > MaxFrames) $fatal(1, "bad frame count");
    base = 0;
    for (int f = 0; f < frame_count; f++) begin
      int unsigned short_flag;
      code = $fscanf(fd, "%d %d %f", short_flag, frame_gap[f], frame_limit[f]);
      if (code != 3) $fatal(1, "bad frame header %0d", f);
      frame_short[f] = short_flag != 0;
      frame_base[f]  = base;
      for (int unsigned t = 0; t < pairs_of(f); t++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d",
            in_value[base+t][0],
            in_value[base+t][1],
            in_value[base+t][2],
            in_value[base+t][3]
        );
        if (code != 4) $fatal(1, "bad input pair in frame %0d", f);
      end
      base += pairs_of(f);
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    for (int unsigned p = 0; p < base; p++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %f %f %f %f",
          want[p][0],
          want[p][1],
          want[p][2],
          want[p][3],
          reference[p][0],
          reference[p][1],
          reference[p][2],
          reference[p][3]
      );
      if (code != 8) $fatal(1, "bad expected line %0d", p);
    end
    $fclose(fd);
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // output monitor
  bit in_frame;
  int unsigned cur_frame;
  int unsigned position;
  int unsigned mismatches;
  real error;

  task automatic check_pair();
    int unsigned index;
    int observed[4];
    index = frame_base[cur_frame] + position;
    observed[0] = int'($signed(out_i[0]));
    observed[1] = int'($signed(out_q[0]));
    observed[2] = int'($signed(out_i[1]));
    observed[3] = int'($signed(out_q[1]));
    if (observed != want[index] || out_short !== frame_short[cur_frame]) begin
      mismatches++;
      if (printed < 20) begin
        $error("frame %0d position %0d: (%0d %0d) (%0d %0d), expected (%0d %0d) (%0d %0d)",
               cur_frame, position, observed[0], observed[1], observed[2], observed[3],
               want[index][0], want[index][1], want[index][2], want[index][3]);
        printed++;
      end
    end
    for (int k = 0; k < 4; k++) begin
      real diff;
      diff = real'(observed[k]) - reference[index][k];
      error += diff * diff;
    end
    position++;
  endtask

  task automatic finish_frame();
    bit ok;
    ok = mismatches == 0;
    if (error > frame_limit[cur_frame]) begin
      ok = 1'b0;
      if (printed < 20) begin
        $error("frame %0d: error energy %f against numpy over the limit %f", cur_frame, error,
               frame_limit[cur_frame]);
        printed++;
      end
    end
    if (ok) passed++;
    else failed++;
    in_frame = 1'b0;
  endtask

  always @(posedge clk) begin
    bit consumed;
    consumed = in_frame;
    if (!rst_n) begin
      in_frame = 1'b0;
    end else if (in_frame) begin
      if (!out_valid || out_first) begin
        mismatches++;
        if (printed < 20) begin
          $error("frame %0d: output broken at position %0d", cur_frame, position);
          printed++;
        end
        finish_frame();
      end else begin
        check_pair();
        if (position == pairs_of(cur_frame)) finish_frame();
      end
    end
    if (rst_n && !consumed && out_valid) begin
      if (due_cycle.size() != 0 && out_first && due_cycle[0] == cycle) begin
        cur_frame = due_frame.pop_front();
        void'(due_cycle.pop_front());
        in_frame = 1'b1;
        position = 0;
        mismatches = 0;
        error = 0.0;
        check_pair();
      end else begin
        stray++;
        if (printed < 20) begin
          $error("cycle %0d: unexpected output (first %0b)", cycle, out_first);
          printed++;
        end
      end
    end
    if (rst_n && due_cycle.size() != 0 && cycle > due_cycle[0]) begin
      if (printed < 20) begin
        $error("frame %0d: out_first missing at cycle %0d", due_frame[0], due_cycle[0]);
        printed++;
      end
      void'(due_cycle.pop_front());
      void'(due_frame.pop_front());
      failed++;
    end
  end

  // driver, on the falling edge
  task automatic idle_inputs();
    in_valid = 1'b0;
    in_first = 1'b0;
    in_short = 1'b0;
    in_i = '0;
    in_q = '0;
  endtask

  task automatic drive_frame(int unsigned frame, int unsigned stop_after);
    int unsigned pairs;
    int unsigned base;
    pairs = pairs_of(frame);
    base  = frame_base[frame];
    for (int unsigned t = 0; t < pairs && t < stop_after; t++) begin
      in_valid = 1'b1;
      in_first = t == 0;
      in_short = frame_short[frame];
      in_i[0]  = InW'(in_value[base+t][0]);
      in_q[0]  = InW'(in_value[base+t][1]);
      in_i[1]  = InW'(in_value[base+t][2]);
      in_q[1]  = InW'(in_value[base+t][3]);
      if (t == 0 && stop_after >= pairs) begin
        due_cycle.push_back(cycle + Latency);
        due_frame.push_back(frame);
      end
      @(negedge clk);
    end
    idle_inputs();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    printed = 0;
    stray = 0;
    in_frame = 1'b0;
    load_vectors();
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // transforms with random gaps, back to back where the gap is zero
    for (int unsigned f = 0; f < frame_count; f++) begin
      repeat (frame_gap[f]) @(negedge clk);
      drive_frame(f, FftLong);
    end
    while (due_cycle.size() != 0 || in_frame) @(negedge clk);

    // reset while two transforms are in the pipeline
    drive_frame(0, FftLong);
    drive_frame(1, 60);
    rst_n = 1'b0;
    due_cycle.delete();
    due_frame.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a transform in the first cycle after reset
    drive_frame(1, FftLong);
    drive_frame(2, FftLong);
    while (due_cycle.size() != 0 || in_frame) @(negedge clk);
    repeat (20) @(negedge clk);

    if (stray != 0) failed++;
    $display("ifft2: %0d transforms, %0d stray outputs", frame_count + 2, stray);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ifft2 test failed");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("0 passed, 1 failed");
    $fatal(1, "ifft2 test timed out");
  end
endmodule
