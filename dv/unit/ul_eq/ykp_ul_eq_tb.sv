module ykp_ul_eq_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 64;
  localparam int unsigned MaxGroups = 16384;
  localparam int unsigned MaxBeats = 131072;
  localparam int unsigned TimeoutCycles = 2000000;
  localparam int unsigned Passes = 4;
  localparam int unsigned AbortLimit = 2000;

  logic clk;
  logic rst_n;

  ykp_ul_item_if item_bus ();
  ykp_ul_beat_if data_bus ();
  ykp_ul_weight_if weight_bus ();
  ykp_ul_slope_if slope_bus ();
  ykp_ul_out_if out_bus ();
  ykp_ul_ctl_if ctl_bus ();

  ykp_ul_eq u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .item(item_bus.eq),
      .data(data_bus.dst),
      .weight(weight_bus.eq),
      .slope(slope_bus.eq),
      .out(out_bus.eq),
      .ctl(ctl_bus.eq)
  );

  assign item_bus.rd_ready = 1'b1;
  assign item_bus.ref_ready = 1'b1;
  assign item_bus.chest_ready = 1'b1;
  assign item_bus.mmse_ready = 1'b1;
  assign item_bus.wr_ready = 1'b1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vectors
  int unsigned item_count;
  item_t items[MaxItems];
  int unsigned item_groups[MaxItems];
  int unsigned item_beats[MaxItems];
  logic [MaxLayers-1:0][AngleW-1:0] item_start[MaxItems];
  logic [MaxLayers-1:0][AngleW-1:0] item_step[MaxItems];
  logic [517:0] weights[MaxGroups];
  logic [127:0] samples[MaxBeats];
  logic [127:0] want_data[MaxBeats];
  logic [39:0] want_addr[MaxBeats];
  logic [3:0] want_flags[MaxBeats];
  int unsigned want_count;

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
    for (int i = 0; i < item_count; i++) begin
      int unsigned cell_index, slot, ext_cp, shortened, num_rb, layers, spacing;
      logic [39:0] addr [4];
      logic [23:0] value[8];
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          cell_index,
          slot,
          ext_cp,
          shortened,
          num_rb,
          layers,
          spacing,
          item_groups[i],
          item_beats[i]
      );
      if (code != 9) $fatal(1, "bad item line %0d", i);
      code = $fscanf(fd, "%h %h %h %h", addr[0], addr[1], addr[2], addr[3]);
      if (code != 4) $fatal(1, "bad item addresses %0d", i);
      for (int v = 0; v < 8; v++) begin
        code = $fscanf(fd, "%h", value[v]);
        if (code != 1) $fatal(1, "bad item slope %0d", i);
      end
      items[i] = '0;
      items[i].cell_id = cell_t'(cell_index);
      items[i].slot = slot[0];
      items[i].ext_cp = ext_cp[0];
      items[i].shortened = shortened[0];
      items[i].num_rb = RbW'(num_rb);
      items[i].layers = LayerCountW'(layers);
      items[i].spacing = SpacingW'(spacing);
      for (int l = 0; l < 4; l++) begin
        items[i].out_addr[l] = addr[l];
        item_start[i][l] = value[l];
        item_step[i][l] = value[4+l];
      end
    end
    $fclose(fd);
    $readmemh("weights.hex", weights);
    $readmemh("data.hex", samples);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    want_count = 0;
    while (!$feof(
        fd
    )) begin
      int unsigned item_last, last, first, cell_index;
      code = $fscanf(
          fd,
          "%d %d %d %d %h %h",
          item_last,
          last,
          first,
          cell_index,
          want_addr[want_count],
          want_data[want_count]
      );
      if (code != 6) break;
      want_flags[want_count] = {item_last[0], last[0], first[0], cell_index[0]};
      want_count++;
    end
    $fclose(fd);
  endtask

  longint unsigned cycle;
  int unsigned errors;
  int unsigned seen;
  int unsigned pass;
  int unsigned cell_beats[NumCells][$];
  int unsigned cell_seen[NumCells];
  bit checking;
  bit in_order;
  bit skip_cell0;
  bit stop_drivers;
  int unsigned data_items_sent;
  int unsigned printed;
  int unsigned ready_percent;
  int unsigned gap_percent;

  longint unsigned data_taken;
  longint unsigned data_stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // data beats held back by the equalizer
  always @(posedge clk) begin
    if (rst_n && data_bus.valid) begin
      if (data_bus.ready) data_taken++;
      else data_stalled++;
    end
  end

  // output check with random backpressure, per cell and, where no cell is aborted, in order
  always @(posedge clk) begin
    out_bus.ready <= ($urandom % 100) < ready_percent;
    if (rst_n && checking && out_bus.valid && out_bus.ready) begin
      logic [3:0] flags;
      int unsigned c;
      int unsigned want;
      flags = {out_bus.item_last, out_bus.last, out_bus.first, out_bus.cell_id[0]};
      c = out_bus.cell_id;
      want = in_order ? seen : (cell_seen[c] < cell_beats[c].size() ? cell_beats[c][cell_seen[c]] : want_count);
      if (want >= want_count) begin
        errors++;
        if (printed++ < 20)
          $error("pass %0d cycle %0d: output beat beyond those expected", pass, cycle);
      end else if (out_bus.data !== want_data[want] || flags !== want_flags[want] ||
                   (out_bus.first && out_bus.addr !== want_addr[want])) begin
        errors++;
        if (printed++ < 20) begin
          $error("pass %0d cycle %0d beat %0d: data %h flags %b addr %h, expected %h %b %h", pass,
                 cycle, want, out_bus.data, flags, out_bus.addr, want_data[want], want_flags[want],
                 want_addr[want]);
        end
      end
      seen++;
      cell_seen[c]++;
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // the transfer happens at the edge after a cycle in which ready was high
  task automatic handshake_item();
    do @(negedge clk); while (!item_bus.fire && !stop_drivers);
    @(posedge clk);
  endtask

  task automatic handshake_slope();
    do @(negedge clk); while (!slope_bus.ready && !stop_drivers);
    @(posedge clk);
  endtask

  task automatic handshake_weight();
    do @(negedge clk); while (!weight_bus.ready && !stop_drivers);
    @(posedge clk);
  endtask

  task automatic handshake_data();
    do @(negedge clk); while (!data_bus.ready && !stop_drivers);
    @(posedge clk);
  endtask

  function automatic bit idle();
    return ($urandom % 100) < gap_percent;
  endfunction

  task automatic drive_items();
    for (int i = 0; i < item_count; i++) begin
      if (stop_drivers) break;
      if (skip_cell0 && items[i].cell_id == 0) continue;
      while (idle()) begin
        item_bus.valid <= 1'b0;
        @(posedge clk);
      end
      item_bus.valid <= 1'b1;
      item_bus.item  <= items[i];
      handshake_item();
    end
    item_bus.valid <= 1'b0;
  endtask

  task automatic drive_slopes();
    for (int i = 0; i < item_count; i++) begin
      if (stop_drivers) break;
      if (skip_cell0 && items[i].cell_id == 0) continue;
      while (idle()) begin
        slope_bus.valid <= 1'b0;
        @(posedge clk);
      end
      slope_bus.valid   <= 1'b1;
      slope_bus.start   <= item_start[i];
      slope_bus.step    <= item_step[i];
      slope_bus.cell_id <= items[i].cell_id;
      handshake_slope();
    end
    slope_bus.valid <= 1'b0;
  endtask

  task automatic drive_weights();
    int unsigned index;
    index = 0;
    for (int i = 0; i < item_count; i++) begin
      // the grid reader returns an item's last DMRS only after the previous item's data
      while (data_items_sent < i && !stop_drivers) begin
        weight_bus.valid <= 1'b0;
        @(posedge clk);
      end
      for (int g = 0; g < item_groups[i]; g++) begin
        if (stop_drivers) break;
        if (skip_cell0 && items[i].cell_id == 0) begin
          index++;
          continue;
        end
        while (idle()) begin
          weight_bus.valid <= 1'b0;
          @(posedge clk);
        end
        weight_bus.valid <= 1'b1;
        {weight_bus.exponent, weight_bus.weight} <= weights[index];
        weight_bus.first <= g == 0;
        weight_bus.last <= g == item_groups[i] - 1;
        weight_bus.cell_id <= items[i].cell_id;
        handshake_weight();
        index++;
      end
    end
    weight_bus.valid <= 1'b0;
  endtask

  task automatic drive_data();
    int unsigned index;
    index = 0;
    for (int i = 0; i < item_count; i++) begin
      for (int b = 0; b < item_beats[i]; b++) begin
        if (stop_drivers) break;
        if (skip_cell0 && items[i].cell_id == 0) begin
          index++;
          continue;
        end
        while (idle()) begin
          data_bus.valid <= 1'b0;
          @(posedge clk);
        end
        data_bus.valid <= 1'b1;
        data_bus.data <= samples[index];
        data_bus.pass <= 2'd0;
        data_bus.last <= b == item_beats[i] - 1;
        data_bus.cell_id <= items[i].cell_id;
        handshake_data();
        index++;
      end
      data_items_sent = i + 1;
    end
    data_bus.valid <= 1'b0;
  endtask

  initial begin
    load_vectors();
    errors = 0;
    data_taken = 0;
    data_stalled = 0;
    seen = 0;
    printed = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 20;
    item_bus.valid = 1'b0;
    item_bus.item = '0;
    data_bus.valid = 1'b0;
    weight_bus.valid = 1'b0;
    slope_bus.valid = 1'b0;
    ctl_bus.abort = '0;
    for (int w = 0; w < want_count; w++) cell_beats[want_flags[w][0]].push_back(w);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;

    // pass 0 in order, pass 1 cut by a reset in mid-traffic, pass 2 in order from the first cycle
    // after that reset, pass 3 aborts cell 0 in mid-traffic
    for (pass = 0; pass < Passes; pass++) begin
      seen = 0;
      cell_seen[0] = 0;
      cell_seen[1] = 0;
      checking = pass != 1;
      in_order = pass != 3;
      skip_cell0 = 1'b0;
      stop_drivers = 1'b0;
      data_items_sent = 0;
      fork
        drive_items();
        drive_slopes();
        drive_weights();
        drive_data();
        if (pass == 1) begin
          wait_cycles(500 + $urandom % 3000);
          stop_drivers = 1'b1;
          rst_n <= 1'b0;
          wait_cycles(3);
          item_bus.valid <= 1'b0;
          slope_bus.valid <= 1'b0;
          weight_bus.valid <= 1'b0;
          data_bus.valid <= 1'b0;
          rst_n <= 1'b1;
        end
        if (pass == 3) begin
          int unsigned held;
          wait_cycles(500 + $urandom % 3000);
          skip_cell0 = 1'b1;
          ctl_bus.abort <= 2'b01;
          held = 0;
          do begin
            @(posedge clk);
            held++;
          end while (u_dut.ctl.eq_busy[0] && held < 10 * AbortLimit);
          // beats and items of cell 0 still offered are taken while the abort holds, as the
          // units ahead would have dropped them themselves
          while ((item_bus.valid && item_bus.item.cell_id == 0) ||
                 (slope_bus.valid && slope_bus.cell_id == 0) ||
                 (weight_bus.valid && weight_bus.cell_id == 0) ||
                 (data_bus.valid && data_bus.cell_id == 0))
          @(posedge clk);
          if (held > AbortLimit) begin
            errors++;
            $error("busy of the aborted cell held %0d cycles", held);
          end
          $display("ul_eq: abort of cell 0 done after %0d cycles, %0d of its %0d beats out", held,
                   cell_seen[0], cell_beats[0].size());
          ctl_bus.abort <= 2'b00;
        end
      join
      if (pass == 3) while (cell_seen[1] < cell_beats[1].size()) @(posedge clk);
      else if (pass != 1) while (seen < want_count) @(posedge clk);
      wait_cycles(200);
      if (u_dut.ctl.eq_busy != '0) begin
        errors++;
        $error("busy flags %b after pass %0d", u_dut.ctl.eq_busy, pass);
      end
    end

    $display(
        "ul_eq: %0d passes of %0d items (one cut by a reset, one with cell 0 aborted), %0d errors",
        Passes, item_count, errors);
    $display("ul_eq: %0d data beats taken, %0d cycles held back", data_taken, data_stalled);
    $display("%0d passed, %0d failed", errors == 0 ? Passes * item_count : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "ul_eq test failed");
    $finish;
  end

  initial begin
    wait_cycles(TimeoutCycles);
    $display("ul_eq: %0d of %0d beats seen at the time-out", seen, want_count);
    $display("0 passed, 1 failed");
    $fatal(1, "ul_eq test timed out");
  end
endmodule
