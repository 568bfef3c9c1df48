module ykp_ul_mmse_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 256;
  localparam int unsigned MaxGroups = 16384;
  localparam int unsigned TimeoutCycles = 4000000;
  localparam int unsigned Passes = 4;
  localparam int unsigned AbortLimit = 64;
  localparam int unsigned RateGroups = 100;

  logic clk;
  logic rst_n;

  ykp_ul_item_if item_bus ();
  ykp_ul_chan_if chan_bus ();
  ykp_ul_weight_if weight_bus ();
  ykp_ul_gain_if gain_bus ();
  ykp_ul_ctl_if ctl_bus ();

  ykp_ul_mmse u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .item(item_bus.mmse),
      .chan(chan_bus.mmse),
      .weight(weight_bus.mmse),
      .gain(gain_bus.mmse),
      .ctl(ctl_bus.mmse)
  );

  assign item_bus.rd_ready = 1'b1;
  assign item_bus.ref_ready = 1'b1;
  assign item_bus.chest_ready = 1'b1;
  assign item_bus.eq_ready = 1'b1;
  assign item_bus.wr_ready = 1'b1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors
  int unsigned item_count;
  int unsigned item_cell[MaxItems];
  int unsigned item_layers[MaxItems];
  int unsigned item_groups[MaxItems];
  int unsigned item_sigma[MaxItems];
  int item_scale[MaxItems];
  logic [511:0] chans[MaxGroups];
  logic [517:0] want_weights[MaxGroups];
  logic [63:0] want_gains[MaxItems];
  int unsigned group_total;

  task automatic load_vectors();
    string items_path;
    string bins_path;
    int fd;
    int code;
    if (!$value$plusargs("items=%s", items_path)) items_path = "items.txt";
    if (!$value$plusargs("bins=%s", bins_path)) bins_path = "bins.hex";
    fd = $fopen(items_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", items_path);
    code = $fscanf(fd, "%d", item_count);
    if (code != 1 || item_count > MaxItems) $fatal(1, "bad item count");
    group_total = 0;
    for (int i = 0; i < item_count; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d",
          item_cell[i],
          item_layers[i],
          item_groups[i],
          item_sigma[i],
          item_scale[i]
      );
      if (code != 5) $fatal(1, "bad item line %0d", i);
      group_total += item_groups[i];
    end
    $fclose(fd);
    $readmemh("chan.hex", chans);
    $readmemh(bins_path, want_weights);
    $readmemh("gains.hex", want_gains);
  endtask

  longint unsigned cycle;
  int unsigned errors;
  int unsigned printed;
  int unsigned ready_percent;
  int unsigned gap_percent;
  int unsigned pass;
  int unsigned weights_seen;
  int unsigned gains_seen;

  // rate and latency per layer count, measured in the pass without gaps
  longint unsigned accept_cycle[$];
  int unsigned accept_layers[$];
  longint unsigned last_accept;
  int unsigned last_layers;
  longint unsigned interval_sum[5];
  int unsigned interval_count[5];
  int unsigned interval_max[5];
  int unsigned latency_max[5];
  longint unsigned latency_sum[5];
  int unsigned latency_count[5];
  bit weight_waiting;
  int unsigned current_layers;
  bit long_item;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (rst_n && chan_bus.valid && chan_bus.ready) begin
      if (pass == 0 && last_layers == current_layers && !chan_bus.first && long_item) begin
        int unsigned interval;
        interval = int'(cycle - last_accept);
        interval_sum[current_layers] += interval;
        interval_count[current_layers]++;
        if (interval > interval_max[current_layers]) interval_max[current_layers] = interval;
      end
      last_accept = cycle;
      last_layers = current_layers;
      accept_cycle.push_back(cycle);
      accept_layers.push_back(current_layers);
    end
  end

  // weights and gains in order, bit for bit
  int unsigned weight_index;
  int unsigned gain_index;
  int unsigned cell_groups[NumCells][$];
  int unsigned cell_items[NumCells][$];
  int unsigned cell_weight_index[NumCells];
  int unsigned cell_gain_index[NumCells];
  bit checking;
  bit in_order;
  bit skip_cell0;
  bit stop_drivers;

  always @(posedge clk) begin
    weight_bus.ready <= ($urandom % 100) < ready_percent;
    gain_bus.ready   <= ($urandom % 100) < ready_percent;
    if (rst_n && weight_bus.valid && !weight_waiting) begin
      longint unsigned start;
      int unsigned layers;
      int unsigned latency;
      weight_waiting = 1'b1;
      start = accept_cycle.pop_front();
      layers = accept_layers.pop_front();
      latency = int'(cycle - start);
      if (pass == 0) begin
        latency_sum[layers] += latency;
        latency_count[layers]++;
        if (latency > latency_max[layers]) latency_max[layers] = latency;
      end
    end
    if (rst_n && checking && weight_bus.valid && weight_bus.ready) begin
      logic [517:0] observed;
      int unsigned c;
      weight_waiting = 1'b0;
      observed = {weight_bus.exponent, weight_bus.weight};
      c = weight_bus.cell_id;
      if (cell_weight_index[c] >= cell_groups[c].size() ||
          observed !== want_weights[cell_groups[c][cell_weight_index[c]]]) begin
        errors++;
        if (printed++ < 10)
          $error("pass %0d: weights %h of cell %0d out of place", pass, observed, c);
      end
      cell_weight_index[c]++;
      if (in_order && observed !== want_weights[weight_index]) begin
        errors++;
        if (printed++ < 10) begin
          $error("pass %0d group %0d: weights %h, expected %h", pass, weight_index, observed,
                 want_weights[weight_index]);
        end
      end
      weight_index++;
      weights_seen++;
    end
    if (rst_n && checking && gain_bus.valid && gain_bus.ready) begin
      int unsigned c;
      c = gain_bus.cell_id;
      if (cell_gain_index[c] >= cell_items[c].size() ||
          gain_bus.gain !== want_gains[cell_items[c][cell_gain_index[c]]]) begin
        errors++;
        if (printed++ < 10)
          $error("pass %0d: gains %h of cell %0d out of place", pass, gain_bus.gain, c);
      end
      cell_gain_index[c]++;
      if (in_order && gain_bus.gain !== want_gains[gain_index]) begin
        errors++;
        if (printed++ < 10) begin
          $error("pass %0d item %0d: gains %h, expected %h", pass, gain_index, gain_bus.gain,
                 want_gains[gain_index]);
        end
      end
      gain_index++;
      gains_seen++;
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    return ($urandom % 100) < gap_percent;
  endfunction

  // the transfer happens at the edge after a cycle in which ready was high
  task automatic handshake_item();
    do @(negedge clk); while (!item_bus.fire && !stop_drivers);
    @(posedge clk);
  endtask

  task automatic handshake_chan();
    do @(negedge clk); while (!chan_bus.ready && !stop_drivers);
    @(posedge clk);
  endtask

  task automatic drive_items();
    for (int i = 0; i < item_count; i++) begin
      item_t entry;
      if (stop_drivers) break;
      if (skip_cell0 && item_cell[i] == 0) continue;
      while (idle()) begin
        item_bus.valid <= 1'b0;
        @(posedge clk);
      end
      entry = '0;
      entry.cell_id = cell_t'(item_cell[i]);
      entry.layers = LayerCountW'(item_layers[i]);
      item_bus.valid <= 1'b1;
      item_bus.item  <= entry;
      handshake_item();
    end
    item_bus.valid <= 1'b0;
  endtask

  task automatic drive_chan();
    int unsigned index;
    index = 0;
    for (int i = 0; i < item_count; i++) begin
      for (int g = 0; g < item_groups[i]; g++) begin
        if (stop_drivers) break;
        if (skip_cell0 && item_cell[i] == 0) begin
          index++;
          continue;
        end
        while (idle()) begin
          chan_bus.valid <= 1'b0;
          @(posedge clk);
        end
        chan_bus.valid <= 1'b1;
        chan_bus.chan <= chans[index];
        chan_bus.sigma <= SigmaW'(item_sigma[i]);
        chan_bus.scale <= ScaleW'(item_scale[i]);
        chan_bus.first <= g == 0;
        chan_bus.last <= g == item_groups[i] - 1;
        chan_bus.cell_id <= cell_t'(item_cell[i]);
        current_layers <= item_layers[i];
        long_item <= item_groups[i] >= RateGroups;
        handshake_chan();
        index++;
      end
    end
    chan_bus.valid <= 1'b0;
  endtask

  initial begin
    load_vectors();
    errors = 0;
    printed = 0;
    weights_seen = 0;
    gains_seen = 0;
    weight_waiting = 1'b0;
    last_layers = 0;
    for (int l = 0; l <= 4; l++) begin
      interval_sum[l] = 0;
      interval_count[l] = 0;
      interval_max[l] = 0;
      latency_sum[l] = 0;
      latency_count[l] = 0;
      latency_max[l] = 0;
    end
    item_bus.valid = 1'b0;
    item_bus.item = '0;
    chan_bus.valid = 1'b0;
    ctl_bus.abort = '0;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    // per-cell order of groups and items
    begin
      int unsigned index;
      index = 0;
      for (int i = 0; i < item_count; i++) begin
        cell_items[item_cell[i]].push_back(i);
        for (int g = 0; g < item_groups[i]; g++) cell_groups[item_cell[i]].push_back(index++);
      end
    end

    // pass 0 streams without gaps for the measurements, pass 1 with gaps and backpressure,
    // pass 2 is cut by a reset in mid-traffic and pass 3 aborts cell 0 in mid-traffic
    for (pass = 0; pass < Passes; pass++) begin
      weight_index = 0;
      gain_index   = 0;
      for (int c = 0; c < NumCells; c++) begin
        cell_weight_index[c] = 0;
        cell_gain_index[c]   = 0;
      end
      ready_percent = pass == 0 ? 100 : 60;
      gap_percent = pass == 0 ? 0 : 30;
      checking = pass != 2;
      in_order = pass < 2;
      skip_cell0 = 1'b0;
      stop_drivers = 1'b0;
      fork
        drive_items();
        drive_chan();
        if (pass == 2) begin
          wait_cycles(200 + $urandom % 1500);
          stop_drivers = 1'b1;
          rst_n <= 1'b0;
          wait_cycles(3);
          item_bus.valid <= 1'b0;
          chan_bus.valid <= 1'b0;
          accept_cycle.delete();
          accept_layers.delete();
          weight_waiting = 1'b0;
          rst_n <= 1'b1;
        end
        if (pass == 3) begin
          int unsigned held;
          wait_cycles(300 + $urandom % 1500);
          skip_cell0 = 1'b1;
          ctl_bus.abort <= 2'b01;
          held = 0;
          do begin
            @(posedge clk);
            held++;
          end while (u_dut.ctl.mmse_busy[0] && held < 10 * AbortLimit);
          // a beat or item of cell 0 still offered by the drivers is taken while the abort holds,
          // as the estimator and the scheduler would have dropped it themselves
          while ((chan_bus.valid && chan_bus.cell_id == 0) || (item_bus.valid && item_bus.item.cell_id == 0))
          @(posedge clk);
          if (held > AbortLimit) begin
            errors++;
            $error("busy of the aborted cell held %0d cycles", held);
          end
          ctl_bus.abort <= 2'b00;
        end
      join
      if (pass != 2) begin
        while (cell_weight_index[1] < cell_groups[1].size() ||
               cell_gain_index[1] < cell_items[1].size() ||
               (pass != 3 && (cell_weight_index[0] < cell_groups[0].size() ||
                              cell_gain_index[0] < cell_items[0].size())))
        @(posedge clk);
      end
      wait_cycles(400);
      if (u_dut.ctl.mmse_busy != '0) begin
        errors++;
        $error("busy flags %b after pass %0d", u_dut.ctl.mmse_busy, pass);
      end
      if (pass == 3) begin
        $display("ul_mmse: abort of cell 0 after %0d of its %0d groups, cell 1 complete",
                 cell_weight_index[0], cell_groups[0].size());
      end
    end

    for (int l = 1; l <= 4; l++) begin
      if (interval_count[l] != 0) begin
        $display(
            "ul_mmse: %0d layers: %0d cycles per group on average in items of %0d groups, %0d at most; latency %0d on average, %0d at most",
            l, interval_sum[l] / interval_count[l], RateGroups, interval_max[l],
            latency_sum[l] / latency_count[l], latency_max[l]);
      end
    end
    $display(
        "ul_mmse: %0d passes of %0d items, %0d weight beats and %0d gain beats checked, %0d errors",
        Passes, item_count, weights_seen, gains_seen, errors);
    $display("%0d passed, %0d failed", errors == 0 ? Passes * item_count : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "ul_mmse test failed");
    $finish;
  end

  initial begin
    wait_cycles(TimeoutCycles);
    $display("ul_mmse: %0d weight beats seen at the time-out", weights_seen);
    $display("0 passed, 1 failed");
    $fatal(1, "ul_mmse test timed out");
  end
endmodule
