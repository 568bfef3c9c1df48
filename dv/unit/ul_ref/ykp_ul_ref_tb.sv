module ykp_ul_ref_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 64;
  localparam int unsigned MaxValues = 65536;
  localparam longint unsigned TimeoutCycles = 400000;
  localparam int unsigned FormulaLsb = 14;
  localparam int unsigned BusyBound = 24;

  logic clk;
  logic rst_n;

  ykp_ul_item_if item ();
  ykp_ul_ref_if refseq ();
  ykp_ul_ctl_if ctl ();

  ykp_ul_ref u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .item(item.refgen),
      .refseq(refseq.refgen),
      .ctl(ctl.refgen)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign item.rd_ready = 1'b1;
  assign item.chest_ready = 1'b1;
  assign item.mmse_ready = 1'b1;
  assign item.eq_ready = 1'b1;
  assign item.wr_ready = 1'b1;

  int unsigned item_count;
  int unsigned item_cell[MaxItems];
  int unsigned item_rb[MaxItems];
  int unsigned item_root[MaxItems];
  int unsigned item_nzc[MaxItems];
  logic [47:0] item_list[MaxItems];
  int unsigned item_pressure[MaxItems];
  int unsigned item_base[MaxItems];
  bit item_aborted[MaxItems];
  logic [31:0] exact[MaxValues];
  logic [31:0] ideal[MaxValues];

  int unsigned errors;
  int unsigned checks;
  int unsigned worst;
  int unsigned dropped_items;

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
    if (code != 1 || item_count > MaxItems) $fatal(1, "bad item count");
    base = 0;
    for (int i = 0; i < item_count; i++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %h %d",
          item_cell[i],
          item_rb[i],
          item_root[i],
          item_nzc[i],
          item_list[i],
          item_pressure[i]
      );
      if (code != 6) $fatal(1, "bad item line %0d", i);
      item_base[i] = base;
      base += 12 * item_rb[i];
    end
    $fclose(fd);
    fd = $fopen(bins_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", bins_path);
    for (int v = 0; v < base; v++) begin
      code = $fscanf(fd, "%h %h", exact[v], ideal[v]);
      if (code != 2) $fatal(1, "bad value line %0d", v);
    end
    $fclose(fd);
  endtask

  function automatic void note_error(string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endfunction

  function automatic int unsigned distance(logic [15:0] a, logic [15:0] b);
    int diff;
    diff = int'($signed(a)) - int'($signed(b));
    return (diff < 0) ? -diff : diff;
  endfunction

  // items; one item of cell 1 in the middle of the list is aborted while it streams
  int unsigned abort_item;
  bit abort_started;
  int unsigned offered;

  task automatic offer_items();
    for (int i = 0; i < item_count; i++) begin
      item.valid <= 1'b1;
      item.item <= '0;
      item.item.cell_id <= cell_t'(item_cell[i]);
      item.item.num_rb <= RbW'(item_rb[i]);
      item.item.root <= NzcW'(item_root[i]);
      item.item.nzc <= NzcW'(item_nzc[i]);
      item.item.phase_list <= item_list[i];
      @(posedge clk);
      while (!item.fire) @(posedge clk);
      offered = i + 1;
      item.valid <= 1'b0;
      repeat (1 + $urandom_range(0, 2)) @(posedge clk);
    end
  endtask

  // consumer with backpressure and the abort
  int unsigned take_item;
  int unsigned take_pass;
  int unsigned take_k;
  longint unsigned cycle;

  always_ff @(posedge clk) begin
    int unsigned pressure;
    pressure = (take_item < item_count) ? item_pressure[take_item] : 0;
    refseq.ready <= (pressure == 0) ? 1'b1 : (pressure == 1) ? ($urandom_range(
        0, 3
    ) != 0) : ($urandom_range(
        0, 1
    ) != 0);
  end

  // abort of cell 1 after 100 values of the third item from the end; the next item of cell 1
  // waits in the queue and is dropped with it
  int unsigned abort_cycles;

  always @(posedge clk) begin
    if (!abort_started && take_item == abort_item && take_pass == 0 && take_k == 100) begin
      ctl.abort <= 2'b10;
      abort_started <= 1'b1;
      item_aborted[abort_item] = 1'b1;
      item_aborted[abort_item+1] = 1'b1;
      abort_cycles = 0;
    end else if (ctl.abort != '0) begin
      abort_cycles++;
      if (refseq.valid && refseq.cell_id == 1'b1) note_error("value of the aborted cell presented");
      if (abort_cycles == BusyBound + 1 && ctl.ref_busy[1]) begin
        note_error("ref_busy of the aborted cell still high");
      end
      if (abort_cycles == BusyBound + 8) ctl.abort <= 2'b00;
    end
  end

  always @(posedge clk) begin
    if (rst_n && refseq.valid && refseq.ready) begin
      // values of a dropped item may stop at any point
      while (take_item < item_count && item_aborted[take_item] && abort_started) begin
        take_item++;
        take_pass = 0;
        take_k = 0;
        dropped_items++;
      end
      if (take_item >= item_count) begin
        note_error("value after the last item");
      end else begin
        int unsigned index;
        index = item_base[take_item] + take_k;
        checks++;
        if (refseq.value !== exact[index]) begin
          note_error($sformatf(
                     "item %0d pass %0d k %0d value %08x want %08x",
                     take_item,
                     take_pass + 1,
                     take_k,
                     refseq.value,
                     exact[index]
                     ));
        end
        if (distance(refseq.value.i, ideal[index][15:0]) > worst)
          worst = distance(refseq.value.i, ideal[index][15:0]);
        if (distance(refseq.value.q, ideal[index][31:16]) > worst)
          worst = distance(refseq.value.q, ideal[index][31:16]);
        if (refseq.cell_id != cell_t'(item_cell[take_item])) note_error("cell");
        if (refseq.last != (take_k == 12 * item_rb[take_item] - 1)) note_error("last");
        if (take_k == 12 * item_rb[take_item] - 1) begin
          take_k = 0;
          if (take_pass == 2) begin
            take_pass = 0;
            take_item++;
          end else begin
            take_pass++;
          end
        end else begin
          take_k++;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    item.valid = 1'b0;
    ctl.abort = '0;
    load_vectors();
    abort_item = item_count - 3;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      offer_items();
    join_none
    cycle = 0;
    while (take_item < item_count && cycle < TimeoutCycles) begin
      @(posedge clk);
      cycle++;
      while (take_item < item_count && item_aborted[take_item] && abort_started) begin
        take_item++;
        take_pass = 0;
        take_k = 0;
        dropped_items++;
      end
    end
    if (cycle >= TimeoutCycles) note_error("cycle watchdog expired");
    if (worst > FormulaLsb) note_error($sformatf("%0d LSB from the formula", worst));
    $display("%0d items (%0d dropped by the abort), %0d values checked, largest difference %0d LSB",
             item_count, dropped_items, checks, worst);
    $display("%0d passed, %0d failed", (errors == 0) ? item_count : 0, errors);
    if (errors != 0) $fatal(1, "ul_ref bench failed");
    $finish;
  end

endmodule
