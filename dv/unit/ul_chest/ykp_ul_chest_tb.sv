module ykp_ul_chest_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 256;
  localparam int unsigned MaxBeats = 65536;
  localparam int unsigned MaxLines = 32768;
  localparam longint unsigned TimeoutCycles = 200000;

  logic clk;
  logic rst_n;

  ykp_ul_item_if item ();
  ykp_ul_beat_if dmrs ();
  ykp_ul_ref_if refseq ();
  ykp_ul_chan_if chan ();
  ykp_ul_slope_if slope ();
  ykp_ul_est_if est ();
  ykp_ul_ctl_if ctl ();

  ykp_ul_chest u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .item(item.chest),
      .dmrs(dmrs.dst),
      .refseq(refseq.chest),
      .chan(chan.chest),
      .slope(slope.chest),
      .est(est.chest),
      .ctl(ctl.chest)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign item.rd_ready   = 1'b1;
  assign item.ref_ready  = 1'b1;
  assign item.mmse_ready = 1'b1;
  assign item.eq_ready   = 1'b1;
  assign item.wr_ready   = 1'b1;
  // abort of cell 1 in the second pass of the third item from the end
  int unsigned abort_item;
  bit abort_started;
  bit item_aborted[MaxItems];
  int unsigned abort_cycles;
  int unsigned busy_fell;

  always @(posedge clk) begin
    if (ctl.abort != '0) begin
      abort_cycles <= abort_cycles + 1;
      if (abort_cycles == 17 && ctl.chest_busy[1]) note_error("chest_busy of the aborted cell");
      if (!ctl.chest_busy[1] && busy_fell == 0) busy_fell <= abort_cycles + 1;
      if ((chan.valid && chan.cell_id) || (slope.valid && slope.cell_id) || (est.valid && est.cell_id))
        note_error("output of the aborted cell presented");
      if (abort_cycles == 24) ctl.abort <= '0;
    end
  end

  // vectors
  int unsigned item_count;
  int unsigned item_cell[MaxItems];
  int unsigned item_rb[MaxItems];
  int unsigned item_layers[MaxItems];
  int unsigned item_spacing[MaxItems];
  int unsigned item_smooth[MaxItems];
  int unsigned item_occ[MaxItems];
  int unsigned item_shift[MaxItems][4];
  longint unsigned item_floor[MaxItems];
  int unsigned item_pressure[MaxItems];
  int unsigned item_base[MaxItems];
  logic [127:0] beat_data[MaxBeats];
  logic [31:0] beat_ref[MaxBeats];
  string expect_lines[$];

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;

  task automatic load_vectors();
    string items_path;
    string bins_path;
    int fd;
    int code;
    int unsigned base;
    string line;
    if (!$value$plusargs("items=%s", items_path)) items_path = "items.txt";
    if (!$value$plusargs("bins=%s", bins_path)) bins_path = "bins.hex";
    fd = $fopen(items_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", items_path);
    code = $fscanf(fd, "%d", item_count);
    if (code != 1 || item_count > MaxItems) $fatal(1, "bad item count");
    base = 0;
    for (int i = 0; i < item_count; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d",
          item_cell[i],
          item_rb[i],
          item_layers[i],
          item_spacing[i],
          item_smooth[i],
          item_occ[i],
          item_shift[i][0],
          item_shift[i][1],
          item_shift[i][2],
          item_shift[i][3],
          item_floor[i],
          item_pressure[i]
      );
      if (code != 12) $fatal(1, "bad item line %0d", i);
      item_base[i] = base;
      base += 12 * item_rb[i];
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    for (int b = 0; b < base; b++) begin
      code = $fscanf(fd, "%h %h", beat_data[b], beat_ref[b]);
      if (code != 2) $fatal(1, "bad beat line %0d", b);
    end
    $fclose(fd);
    fd = $fopen("expect.txt", "r");
    if (fd == 0) $fatal(1, "cannot open expect.txt");
    while ($fgets(line, fd)) expect_lines.push_back(line);
    $fclose(fd);
  endtask

  // stimulus
  task automatic offer_items();
    for (int i = 0; i < item_count; i++) begin
      if (item_aborted[i]) continue;
      item.valid <= 1'b1;
      item.item <= '0;
      item.item.cell_id <= cell_t'(item_cell[i]);
      item.item.num_rb <= RbW'(item_rb[i]);
      item.item.layers <= LayerCountW'(item_layers[i]);
      item.item.spacing <= SpacingW'(item_spacing[i]);
      item.item.smooth <= SmoothW'(item_smooth[i]);
      item.item.occ_neg <= MaxLayers'(item_occ[i]);
      for (int l = 0; l < 4; l++) item.item.shift[l] <= ShiftW'(item_shift[i][l]);
      item.item.noise_floor <= NoiseW'(item_floor[i]);
      @(posedge clk);
      while (!item.fire) @(posedge clk);
      item.valid <= 1'b0;
      repeat (1 + $urandom_range(0, 3)) @(posedge clk);
    end
  endtask

  // dmrs and reference values, three passes per item, each stream with its own gaps
  int unsigned current_item;

  task automatic drive_dmrs();
    for (int i = 0; i < item_count; i++) begin
      for (int pass = 1; pass <= 3; pass++) begin
        for (int k = 0; k < 12 * item_rb[i]; k++) begin
          if (item_aborted[i]) break;
          if (i == abort_item && pass == 2 && k == 50) begin
            ctl.abort <= 2'b10;
            abort_started <= 1'b1;
            item_aborted[abort_item]   = 1'b1;
            item_aborted[abort_item+1] = 1'b1;
            break;
          end
          if (item_pressure[i] != 0) begin
            while ($urandom_range(
                0, 3
            ) == 0) begin
              dmrs.valid <= 1'b0;
              @(posedge clk);
            end
          end
          dmrs.valid <= 1'b1;
          dmrs.data <= beat_data[item_base[i]+k];
          dmrs.pass <= 2'(pass);
          dmrs.last <= k == 12 * item_rb[i] - 1;
          dmrs.cell_id <= cell_t'(item_cell[i]);
          @(posedge clk);
          while (!dmrs.ready) @(posedge clk);
        end
      end
    end
    dmrs.valid <= 1'b0;
  endtask

  task automatic drive_ref();
    for (int i = 0; i < item_count; i++) begin
      for (int pass = 1; pass <= 3; pass++) begin
        for (int k = 0; k < 12 * item_rb[i]; k++) begin
          if (item_aborted[i]) begin
            refseq.valid <= 1'b0;
            break;
          end
          if (item_pressure[i] == 2) begin
            while ($urandom_range(
                0, 2
            ) == 0) begin
              refseq.valid <= 1'b0;
              @(posedge clk);
            end
          end
          refseq.valid <= 1'b1;
          refseq.value <= beat_ref[item_base[i]+k];
          refseq.last <= k == 12 * item_rb[i] - 1;
          refseq.cell_id <= cell_t'(item_cell[i]);
          @(posedge clk);
          while (!refseq.ready) @(posedge clk);
        end
      end
    end
    refseq.valid <= 1'b0;
  endtask

  // checks
  int unsigned slope_item;
  int unsigned est_item;
  int unsigned chan_item;
  int unsigned chan_group;
  int unsigned line_index [MaxItems];

  function automatic void note_error(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endfunction

  initial begin
    line_index[0] = 0;
  end

  function automatic int unsigned groups_of(int unsigned i);
    return 12 * item_rb[i] / item_spacing[i];
  endfunction

  task automatic check_outputs();
    int unsigned line_base;
    forever begin
      @(posedge clk);
      while (abort_started && slope_item < item_count && item_aborted[slope_item]) slope_item++;
      while (abort_started && est_item < item_count && item_aborted[est_item]) est_item++;
      while (abort_started && chan_item < item_count && item_aborted[chan_item]) begin
        chan_item++;
        chan_group = 0;
      end
      if (slope.valid && slope.ready) begin
        string want;
        string got;
        line_base = 0;
        for (int i = 0; i < slope_item; i++) line_base += 2 + groups_of(i);
        want = expect_lines[line_base];
        got  = "";
        for (int l = 0; l < 4; l++) got = {got, $sformatf("%06x ", slope.start[l])};
        for (int l = 0; l < 4; l++) got = {got, $sformatf("%06x ", slope.step[l])};
        checks++;
        if (got.substr(0, 54) != want.substr(0, 54)) begin
          note_error($sformatf("item %0d slope %s want %s", slope_item, got, want));
        end
        if (slope.cell_id != cell_t'(item_cell[slope_item])) note_error("slope cell");
        slope_item++;
      end
      if (est.valid && est.ready) begin
        string want;
        string got;
        line_base = 0;
        for (int i = 0; i < est_item; i++) line_base += 2 + groups_of(i);
        want = expect_lines[line_base+1];
        got  = $sformatf("%08x ", est.est.noise);
        for (int l = 0; l < 4; l++) got = {got, $sformatf("%08x ", est.est.power[l])};
        for (int l = 0; l < 4; l++) got = {got, $sformatf("%04x ", est.est.offset[l])};
        checks++;
        if (got.substr(0, 63) != want.substr(0, 63)) begin
          note_error($sformatf("item %0d est %s want %s", est_item, got, want));
        end
        est_item++;
      end
      if (chan.valid && chan.ready) begin
        logic [5:0] scale_bits;
        string want;
        string got;
        line_base = 0;
        for (int i = 0; i < chan_item; i++) line_base += 2 + groups_of(i);
        want = expect_lines[line_base+2+chan_group];
        scale_bits = chan.scale;
        got = $sformatf("%06x %02x %0d %0d", chan.sigma, scale_bits, chan.first, chan.last);
        for (int a = 0; a < 4; a++) begin
          for (int l = 0; l < 4; l++) got = {got, $sformatf(" %08x", chan.chan[a][l])};
        end
        checks++;
        if (got != want.substr(0, got.len() - 1)) begin
          note_error($sformatf(
                     "item %0d group %0d chan\n got  %s\n want %s", chan_item, chan_group, got, want
                     ));
        end
        if (chan.cell_id != cell_t'(item_cell[chan_item])) note_error("chan cell");
        chan_group++;
        if (chan_group == groups_of(chan_item)) begin
          chan_group = 0;
          chan_item++;
        end
      end
    end
  endtask

  // backpressure on the outputs, per item as the item's pressure says
  always_ff @(posedge clk) begin
    int unsigned pressure;
    pressure = (chan_item < item_count) ? item_pressure[chan_item] : 0;
    chan.ready  <= (pressure == 0) ? 1'b1 : ($urandom_range(0, 5) != 0);
    slope.ready <= (pressure == 0) ? 1'b1 : ($urandom_range(0, 3) != 0);
    est.ready   <= (pressure == 0) ? 1'b1 : ($urandom_range(0, 3) != 0);
  end

  // cycles in each of the three waits, per item
  longint unsigned wait_cycles[MaxItems][3];
  int unsigned wait_item;

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.load && u_dut.state_q != u_dut.ChestIdle) wait_item <= wait_item + 1;
    else if (rst_n && u_dut.load && wait_item != 0) wait_item <= wait_item + 1;
    if (rst_n && wait_item < MaxItems) begin
      if (u_dut.state_q == u_dut.ChestWait1)
        wait_cycles[wait_item][0] <= wait_cycles[wait_item][0] + 1;
      if (u_dut.state_q == u_dut.ChestWait2)
        wait_cycles[wait_item][1] <= wait_cycles[wait_item][1] + 1;
      if (u_dut.state_q == u_dut.ChestWait3)
        wait_cycles[wait_item][2] <= wait_cycles[wait_item][2] + 1;
    end
  end

  // stalls of the dmrs stream while the estimator waits, per item without pressure
  longint unsigned stall_cycles[MaxItems];
  int unsigned stall_item;
  int unsigned stall_beats;

  always_ff @(posedge clk) begin
    if (rst_n && dmrs.valid && refseq.valid && !dmrs.ready && stall_item < item_count) begin
      stall_cycles[stall_item] <= stall_cycles[stall_item] + 1;
    end
    if (rst_n && dmrs.valid && dmrs.ready) begin
      if (stall_beats + 1 == 36 * item_rb[stall_item]) begin
        stall_beats <= 0;
        stall_item  <= stall_item + 1;
      end else begin
        stall_beats <= stall_beats + 1;
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    ctl.abort = '0;
    item.valid = 1'b0;
    dmrs.valid = 1'b0;
    refseq.valid = 1'b0;
    cycle = 0;
    load_vectors();
    abort_item = item_count - 3;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      offer_items();
      drive_dmrs();
      drive_ref();
      check_outputs();
    join_none
    while (chan_item < item_count && cycle < TimeoutCycles) begin
      @(posedge clk);
      cycle++;
    end
    repeat (20) @(posedge clk);
    if (cycle >= TimeoutCycles) begin
      note_error("cycle watchdog expired");
      $display(
          "state %0d slope %0d est %0d chan %0d/%0d busy f%0d r%0d s%0d st%0d c%0d tail %0d",
          u_dut.state_q, slope_item, est_item, chan_item, chan_group, u_dut.front_busy,
          u_dut.rotate_busy, u_dut.smooth_busy, u_dut.stats_busy, u_dut.cordic_busy,
          u_dut.tail_busy);
    end
    if (slope_item != item_count || est_item != item_count) note_error("missing slope or est");
    for (int i = 0; i < item_count; i++) begin
      if (item_pressure[i] == 0 && i < abort_item) begin
        $display("item %0d: N %0d L %0d G %0d S %0d, dmrs stalled %0d cycles, waits %0d %0d %0d",
                 i, item_rb[i], item_layers[i], item_spacing[i], item_smooth[i], stall_cycles[i],
                 wait_cycles[i][0], wait_cycles[i][1], wait_cycles[i][2]);
      end
    end
    $display("abort of cell 1 in item %0d: chest_busy fell after %0d cycles", abort_item,
             busy_fell);
    if (busy_fell == 0) note_error("abort not seen");
    $display("%0d items, %0d outputs checked", item_count, checks);
    $display("%0d passed, %0d failed", (errors == 0) ? item_count : 0, errors);
    if (errors != 0) $fatal(1, "ul_chest bench failed");
    $finish;
  end

endmodule
