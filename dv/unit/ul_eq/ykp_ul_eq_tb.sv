module ykp_ul_eq_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 64;
  localparam int unsigned MaxGroups = 16384;
  localparam int unsigned MaxBeats = 131072;
  localparam int unsigned TimeoutCycles = 2000000;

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

  // output check with random backpressure
  always @(posedge clk) begin
    out_bus.ready <= ($urandom % 100) < ready_percent;
    if (rst_n && out_bus.valid && out_bus.ready) begin
      logic [3:0] flags;
      flags = {out_bus.item_last, out_bus.last, out_bus.first, out_bus.cell_id[0]};
      if (seen >= want_count) begin
        errors++;
        if (printed++ < 20)
          $error("cycle %0d: output beat beyond the %0d expected", cycle, want_count);
      end else if (out_bus.data !== want_data[seen] || flags !== want_flags[seen] ||
                   (out_bus.first && out_bus.addr !== want_addr[seen])) begin
        errors++;
        if (printed++ < 20) begin
          $error("cycle %0d beat %0d: data %h flags %b addr %h, expected %h %b %h", cycle, seen,
                 out_bus.data, flags, out_bus.addr, want_data[seen], want_flags[seen],
                 want_addr[seen]);
        end
      end
      seen++;
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // the transfer happens at the edge after a cycle in which ready was high
  task automatic handshake_item();
    do @(negedge clk); while (!item_bus.fire);
    @(posedge clk);
  endtask

  task automatic handshake_slope();
    do @(negedge clk); while (!slope_bus.ready);
    @(posedge clk);
  endtask

  task automatic handshake_weight();
    do @(negedge clk); while (!weight_bus.ready);
    @(posedge clk);
  endtask

  task automatic handshake_data();
    do @(negedge clk); while (!data_bus.ready);
    @(posedge clk);
  endtask

  function automatic bit idle();
    return ($urandom % 100) < gap_percent;
  endfunction

  task automatic drive_items();
    for (int i = 0; i < item_count; i++) begin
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
      for (int g = 0; g < item_groups[i]; g++) begin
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
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    fork
      drive_items();
      drive_slopes();
      drive_weights();
      drive_data();
    join
    while (seen < want_count) @(posedge clk);
    wait_cycles(50);
    if (u_dut.ctl.eq_busy != '0) begin
      errors++;
      $error("busy flags %b after the last item", u_dut.ctl.eq_busy);
    end
    $display("ul_eq: %0d items, %0d output beats checked, %0d errors", item_count, seen, errors);
    $display("ul_eq: %0d data beats taken, %0d cycles held back", data_taken, data_stalled);
    $display("%0d passed, %0d failed", errors == 0 ? item_count : 0, errors == 0 ? 0 : 1);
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
