module ykp_rootgen_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_pkg::*;

  localparam int unsigned MaxItems = 1024;
  localparam int unsigned MaxPairs = 524288;
  localparam int unsigned PrepCycles = 400;
  localparam int unsigned TimeoutCycles = 4000000;

  logic clk;
  logic rst_n;

  ykp_root_if root ();

  ykp_rootgen u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .root (root.gen)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors
  int unsigned item_count;
  int unsigned item_root[MaxItems];
  bit item_short[MaxItems];
  int unsigned item_repeats[MaxItems];
  int unsigned item_gap[MaxItems];
  bit item_early[MaxItems];
  int unsigned item_base[MaxItems];
  logic [63:0] formula_bins[MaxPairs];
  logic [63:0] numpy_bins[MaxPairs];

  // expected stream, one entry per cycle a pair is due
  logic [63:0] due_formula[$];
  logic [63:0] due_numpy[$];
  longint unsigned due_cycle[$];
  int unsigned due_stream[$];

  longint unsigned cycle;
  int unsigned streams_total;
  int unsigned stream_errors[];
  int unsigned pair_errors;
  int unsigned numpy_errors;
  int unsigned protocol_errors;
  int unsigned printed;

  function automatic int lsb_distance(logic [15:0] a, logic [15:0] b);
    int diff;
    diff = int'($signed(a)) - int'($signed(b));
    return diff < 0 ? -diff : diff;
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
    code = $fscanf(fd, "%d", item_count);
    if (code != 1 || item_count > MaxItems) $fatal(1, "bad item count in %s", items_path);
    base = 0;
    for (int i = 0; i < item_count; i++) begin
      int unsigned short_flag;
      int unsigned early_flag;
      code = $fscanf(fd, "%d %d %d %d %d", item_root[i], short_flag, item_repeats[i], item_gap[i],
                     early_flag);
      if (code != 5) $fatal(1, "bad item line %0d in %s", i, items_path);
      item_short[i] = short_flag != 0;
      item_early[i] = early_flag != 0;
      item_base[i]  = base;
      base += item_short[i] ? FftShort / 2 : FftLong / 2;
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    for (int unsigned p = 0; p < base; p++) begin
      code = $fscanf(fd, "%h %h", formula_bins[p], numpy_bins[p]);
      if (code != 2) $fatal(1, "bad bin line %0d in %s", p, bins_path);
    end
    $fclose(fd);
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // output check
  always @(posedge clk) begin
    if (rst_n) begin
      if (due_cycle.size() != 0 && due_cycle[0] == cycle) begin
        logic [63:0] observed;
        logic [63:0] want;
        logic [63:0] reference;
        int unsigned stream;
        observed  = {root.bin[1], root.bin[0]};
        want      = due_formula.pop_front();
        reference = due_numpy.pop_front();
        stream    = due_stream.pop_front();
        void'(due_cycle.pop_front());
        if (!root.bin_valid) begin
          protocol_errors++;
          stream_errors[stream]++;
          if (printed < 20) begin
            $error("cycle %0d: bin_valid low where pair of stream %0d is due", cycle, stream);
            printed++;
          end
        end else begin
          if (observed !== want) begin
            pair_errors++;
            stream_errors[stream]++;
            if (printed < 20) begin
              $error("cycle %0d stream %0d: bins %h, expected %h", cycle, stream, observed, want);
              printed++;
            end
          end
          for (int lane = 0; lane < 4; lane++) begin
            if (lsb_distance(observed[16*lane+:16], reference[16*lane+:16]) > 1) begin
              numpy_errors++;
              stream_errors[stream]++;
            end
          end
        end
      end else if (root.bin_valid) begin
        protocol_errors++;
        if (printed < 20) begin
          $error("cycle %0d: bin_valid high with no pair due", cycle);
          printed++;
        end
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // load a root; returns once the handshake is done
  task automatic prepare(int unsigned index);
    root.prep_valid <= 1'b1;
    root.prep_root  <= root_t'(item_root[index]);
    root.prep_short <= item_short[index];
    do @(posedge clk); while (!root.prep_ready);
    root.prep_valid <= 1'b0;
  endtask

  task automatic stream_start(int unsigned index, int unsigned stream);
    int unsigned pairs;
    pairs = item_short[index] ? FftShort / 2 : FftLong / 2;
    root.start <= 1'b1;
    for (int unsigned t = 0; t < pairs; t++) begin
      due_cycle.push_back(cycle + 1 + RootGenLat + t);
      due_formula.push_back(formula_bins[item_base[index]+t]);
      due_numpy.push_back(numpy_bins[item_base[index]+t]);
      due_stream.push_back(stream);
    end
    @(posedge clk);
    root.start <= 1'b0;
  endtask

  initial begin
    int unsigned stream;
    longint unsigned prep_done;
    int unsigned passed;
    int unsigned failed;

    load_vectors();
    streams_total = 0;
    for (int i = 0; i < item_count; i++) streams_total += item_repeats[i];
    stream_errors = new[streams_total + 2];
    pair_errors = 0;
    numpy_errors = 0;
    protocol_errors = 0;
    printed = 0;

    root.prep_valid = 1'b0;
    root.prep_root = '0;
    root.prep_short = 1'b0;
    root.start = 1'b0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(3);

    // first root, then each next root is prepared while the last stream of the current one runs
    prepare(0);
    prep_done = cycle;
    stream = 0;
    for (int i = 0; i < item_count; i++) begin
      int unsigned pairs;
      pairs = item_short[i] ? FftShort / 2 : FftLong / 2;
      while (cycle < prep_done + PrepCycles) @(posedge clk);
      wait_cycles(item_gap[i]);
      for (int r = 0; r < item_repeats[i]; r++) begin
        if (r == item_repeats[i] - (item_early[i] ? 2 : 1) && i + 1 < item_count) begin
          fork
            stream_start(i, stream);
            begin
              // an early preparation must still be running when the last stream starts
              if (item_early[i]) wait_cycles(pairs - 3);
              else @(posedge clk);
              prepare(i + 1);
              prep_done = cycle;
            end
          join_any
          // keep streaming back to back while the preparation proceeds
          wait_cycles(pairs - 1);
          wait fork;
        end else begin
          stream_start(i, stream);
          wait_cycles(pairs - 1);
        end
        stream++;
      end
    end
    wait_cycles(RootGenLat + 4);

    // reset in the middle of a stream, then a preparation in the first cycle after reset
    stream_start(item_count - 1, streams_total);
    wait_cycles(50);
    rst_n <= 1'b0;
    @(posedge clk);
    due_cycle.delete();
    due_formula.delete();
    due_numpy.delete();
    due_stream.delete();
    wait_cycles(3);
    rst_n <= 1'b1;
    if (item_count > 1) begin
      prepare(1);
      wait_cycles(PrepCycles);
      stream_start(1, streams_total + 1);
      wait_cycles((item_short[1] ? FftShort / 2 : FftLong / 2) + RootGenLat + 4);
    end

    if (due_cycle.size() != 0) begin
      protocol_errors++;
      $error("%0d pairs never checked", due_cycle.size());
    end

    passed = 0;
    failed = 0;
    foreach (stream_errors[s]) begin
      if (stream_errors[s] == 0) passed++;
      else failed++;
    end
    if (protocol_errors != 0) failed++;
    $display("rootgen: %0d streams, %0d pairs off the formula, %0d bins over 1 lsb from numpy",
             streams_total, pair_errors, numpy_errors);
    $display("rootgen: %0d protocol errors", protocol_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rootgen test failed");
    $finish;
  end

  initial begin
    wait_cycles(TimeoutCycles);
    $display("0 passed, 1 failed");
    $fatal(1, "rootgen test timed out");
  end
endmodule
