module ykp_fft_core_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_pkg::*;

  localparam int unsigned MaxFrames = 64;
  localparam int unsigned MaxPoints = MaxFrames * FftLong;
  localparam int unsigned LatencyLong = 1065;
  localparam int unsigned LatencyShort = 288;
  localparam int unsigned TimeoutCycles = 1000000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_first;
  logic in_short;
  logic signed [4:0] in_shift;
  logic [3:0] in_halvings;
  cplx_t in_data;
  logic long_idle;
  logic out_valid;
  logic out_first;
  logic [PointW-1:0] out_bin;
  cplx_t out_data;
  exp_t out_exponent;
  logic out_saturated;

  ykp_fft_core u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_first     (in_first),
      .in_short     (in_short),
      .in_shift     (in_shift),
      .in_halvings  (in_halvings),
      .in_data      (in_data),
      .long_idle    (long_idle),
      .out_valid    (out_valid),
      .out_first    (out_first),
      .out_bin      (out_bin),
      .out_data     (out_data),
      .out_exponent (out_exponent),
      .out_saturated(out_saturated)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors
  int unsigned frame_count;
  string frame_kind[MaxFrames];
  bit frame_short[MaxFrames];
  int frame_shift[MaxFrames];
  int frame_halvings[MaxFrames];
  int frame_exponent[MaxFrames];
  bit frame_saturated[MaxFrames];
  int unsigned frame_gap[MaxFrames];
  real frame_input_energy[MaxFrames];
  real frame_low[MaxFrames];
  real frame_high[MaxFrames];
  real frame_error_db[MaxFrames];
  int unsigned frame_base[MaxFrames];
  logic [31:0] in_words[MaxPoints];
  int unsigned want_bin[MaxPoints];
  logic [31:0] want_data[MaxPoints];
  real ref_re[MaxPoints];
  real ref_im[MaxPoints];

  // frames in flight: cycle of the expected out_first and frame index
  longint unsigned due_cycle[$];
  int unsigned due_frame[$];

  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned printed;
  int unsigned stray;

  function automatic int unsigned points_of(int unsigned frame);
    return frame_short[frame] ? FftShort : FftLong;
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
      int unsigned saturated_flag;
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %f %f %f %f",
          frame_kind[f],
          short_flag,
          frame_shift[f],
          frame_halvings[f],
          frame_exponent[f],
          saturated_flag,
          frame_gap[f],
          frame_input_energy[f],
          frame_low[f],
          frame_high[f],
          frame_error_db[f]
      );
      if (code != 11) $fatal(1, "bad frame header %0d", f);
      frame_short[f] = short_flag != 0;
      frame_saturated[f] = saturated_flag != 0;
      frame_base[f] = base;
      for (int unsigned p = 0; p < points_of(f); p++) begin
        code = $fscanf(fd, "%h", in_words[base+p]);
        if (code != 1) $fatal(1, "bad sample in frame %0d", f);
      end
      base += points_of(f);
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    for (int unsigned p = 0; p < base; p++) begin
      code = $fscanf(fd, "%d %h %f %f", want_bin[p], want_data[p], ref_re[p], ref_im[p]);
      if (code != 4) $fatal(1, "bad expected line %0d", p);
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
  real energy;
  real error;

  // Parseval within the block exponent: stored energy times 4^e against M times the input energy
  task automatic finish_frame();
    real exact;
    real ratio;
    real error_db;
    bit  ok;
    ok = mismatches == 0;
    exact = real'(points_of(cur_frame)) * frame_input_energy[cur_frame] *
        (2.0 ** (-2.0 * real'(frame_exponent[cur_frame])));
    if (exact > 0.0) begin
      ratio = energy / exact;
      error_db = 10.0 * $log10((error + 1.0e-30) / exact);
      $display("frame %0d %s M=%0d e=%0d%s: signal-to-rounding %.1f dB, energy x 4^e / (M E) %.5f",
               cur_frame, frame_kind[cur_frame], points_of(cur_frame), frame_exponent[cur_frame],
               frame_saturated[cur_frame] ? " saturated" : "", -error_db, ratio);
      if (ratio < frame_low[cur_frame] || ratio > frame_high[cur_frame] ||
          error_db > frame_error_db[cur_frame]) begin
        ok = 1'b0;
        if (printed < 20) begin
          $error("frame %0d: energy ratio %f outside %f to %f, error %f dB against numpy",
                 cur_frame, ratio, frame_low[cur_frame], frame_high[cur_frame], error_db);
          printed++;
        end
      end
    end else if (energy != 0.0) begin
      ok = 1'b0;
      $error("frame %0d: zero frame gives energy %f", cur_frame, energy);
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
      int unsigned index;
      real diff_re;
      real diff_im;
      logic want_saturated;
      index = frame_base[cur_frame] + position;
      want_saturated = position == points_of(cur_frame) - 1 && frame_saturated[cur_frame];
      if (!out_valid || out_first) begin
        mismatches++;
        if (printed < 20) begin
          $error("frame %0d: output broken at position %0d", cur_frame, position);
          printed++;
        end
        finish_frame();
      end else begin
        if (out_bin !== PointW'(want_bin[index]) || out_data !== want_data[index] ||
            out_exponent !== exp_t'(frame_exponent[cur_frame]) ||
            out_saturated !== want_saturated) begin
          mismatches++;
          if (printed < 20) begin
            $error("frame %0d position %0d: bin %0d data %h exponent %0d saturated %b", cur_frame,
                   position, out_bin, out_data, out_exponent, out_saturated);
            $display("  expected bin %0d data %h exponent %0d saturated %b", want_bin[index],
                     want_data[index], frame_exponent[cur_frame], want_saturated);
            printed++;
          end
        end
        energy += real'(out_data.i) * real'(out_data.i) + real'(out_data.q) * real'(out_data.q);
        diff_re = real'(out_data.i) - ref_re[index];
        diff_im = real'(out_data.q) - ref_im[index];
        error += diff_re * diff_re + diff_im * diff_im;
        position++;
        if (position == points_of(cur_frame)) finish_frame();
      end
    end
    if (rst_n && !consumed && out_valid) begin
      if (due_cycle.size() != 0 && out_first && due_cycle[0] == cycle) begin
        real diff_re;
        real diff_im;
        int unsigned index;
        cur_frame = due_frame.pop_front();
        void'(due_cycle.pop_front());
        in_frame = 1'b1;
        position = 0;
        mismatches = 0;
        energy = 0.0;
        error = 0.0;
        index = frame_base[cur_frame];
        if (out_bin !== PointW'(want_bin[index]) || out_data !== want_data[index] ||
            out_exponent !== exp_t'(frame_exponent[cur_frame]) || out_saturated !== 1'b0) begin
          mismatches++;
          if (printed < 20) begin
            $error("frame %0d first bin: bin %0d data %h exponent %0d saturated %b", cur_frame,
                   out_bin, out_data, out_exponent, out_saturated);
            $display("  expected bin %0d data %h exponent %0d", want_bin[index], want_data[index],
                     frame_exponent[cur_frame]);
            printed++;
          end
        end
        energy = real'(out_data.i) * real'(out_data.i) + real'(out_data.q) * real'(out_data.q);
        diff_re = real'(out_data.i) - ref_re[index];
        diff_im = real'(out_data.q) - ref_im[index];
        error = diff_re * diff_re + diff_im * diff_im;
        position = 1;
      end else begin
        stray++;
        if (printed < 20) begin
          $error("cycle %0d: unexpected output (first %0b, bin %0d)", cycle, out_first, out_bin);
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
    in_shift = '0;
    in_halvings = '0;
    in_data = '0;
  endtask

  task automatic drive_frame(int unsigned frame, int unsigned stop_after);
    int unsigned points;
    points = points_of(frame);
    if (frame_short[frame]) begin
      while (!long_idle) @(negedge clk);
    end
    for (int unsigned p = 0; p < points && p < stop_after; p++) begin
      in_valid = 1'b1;
      in_first = p == 0;
      in_short = frame_short[frame];
      in_shift = 5'(frame_shift[frame]);
      in_halvings = 4'(frame_halvings[frame]);
      in_data = in_words[frame_base[frame]+p];
      if (p == 0 && stop_after >= points) begin
        due_cycle.push_back(cycle + (frame_short[frame] ? LatencyShort : LatencyLong));
        due_frame.push_back(frame);
      end
      @(negedge clk);
    end
    idle_inputs();
  endtask

  initial begin
    int unsigned long_frame;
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

    // frames with random gaps, back to back where the gap is zero
    for (int unsigned f = 0; f < frame_count; f++) begin
      repeat (frame_gap[f]) @(negedge clk);
      drive_frame(f, FftLong);
    end
    while (due_cycle.size() != 0 || in_frame) @(negedge clk);

    // reset in the middle of a frame while another is still in the pipeline
    long_frame = 0;
    while (frame_short[long_frame]) long_frame++;
    drive_frame(long_frame, FftLong);
    repeat (300) @(negedge clk);
    drive_frame(long_frame, 200);
    rst_n = 1'b0;
    due_cycle.delete();
    due_frame.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a frame in the first cycle after reset
    drive_frame(0, FftLong);
    drive_frame(2, FftLong);
    while (due_cycle.size() != 0 || in_frame) @(negedge clk);
    repeat (20) @(negedge clk);

    if (stray != 0) failed++;
    $display("fft_core: %0d frames, %0d stray outputs", frame_count + 2, stray);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fft_core test failed");
    $finish;
  end

  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("0 passed, 1 failed");
    $fatal(1, "fft_core test timed out");
  end
endmodule
