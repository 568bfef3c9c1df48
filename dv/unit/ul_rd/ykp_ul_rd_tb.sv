module ykp_ul_rd_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxItems = 256;
  localparam int unsigned MaxReads = 65536;
  localparam int unsigned MaxBeats = 1048576;
  localparam int unsigned MaxLatency = 100;
  localparam int unsigned MaxItemGap = 2000;
  localparam int unsigned AbortCycles = 20000;

  // watchdog allowances
  // A beat costs under 2.5 cycles here on average, because the memory returns one in 8 of 10 cycles
  // shared by two IDs and the streams take one in 7 of 10. Allow 4, and the full memory latency for
  // every read as if none overlapped.
  localparam int unsigned CyclesPerBeat = 4;
  // The longest span without a beat is an abort's discard of a full return buffer (256 beats) behind
  // the memory latency, a few hundred cycles.
  localparam int unsigned QuietCycles = 2000;

  logic clk;
  logic rst_n;

  logic [0:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [0:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  ykp_ul_fetch_if fetch ();
  ykp_ul_item_if item ();
  ykp_ul_beat_if dmrs ();
  ykp_ul_beat_if data ();
  ykp_ul_rdstat_if rdstat ();
  ykp_ul_ctl_if ctl ();

  ykp_ul_rd u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready),
      .fetch  (fetch.rd),
      .item   (item.rd),
      .dmrs   (dmrs.src),
      .data   (data.src),
      .rdstat (rdstat.rd),
      .ctl    (ctl.rd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign item.ref_ready = 1'b1;
  assign item.chest_ready = 1'b1;
  assign item.mmse_ready = 1'b1;
  assign item.eq_ready = 1'b1;
  assign item.wr_ready = 1'b1;

  // vectors
  int unsigned item_count;
  item_t items[MaxItems];
  int unsigned read_count;
  int unsigned read_item[MaxReads];
  longint unsigned read_addr[MaxReads];
  int unsigned read_beats[MaxReads];
  int unsigned beat_count;
  int unsigned beat_item[MaxBeats];
  longint unsigned beat_addr[MaxBeats];
  int unsigned beat_pass[MaxBeats];
  bit beat_last[MaxBeats];
  longint unsigned error_addr[MaxItems];
  bit item_error[MaxItems];
  int unsigned read_first[MaxItems];
  int unsigned beat_first[MaxItems];
  longint unsigned item_cost[MaxItems];

  // expectations of the fired items
  typedef struct {
    int unsigned item;
    longint unsigned addr;
    int unsigned beats;
    cell_t cell_id;
  } exp_read_t;
  typedef struct {
    int unsigned item;
    longint unsigned addr;
    int unsigned pass;
    bit last;
  } exp_beat_t;
  exp_read_t exp_reads[$];
  exp_read_t late_reads[$];
  exp_beat_t exp_dmrs[NumCells][$];
  exp_beat_t exp_data[NumCells][$];
  bit exp_stat[NumCells][$];
  longint unsigned exp_fetch[$];
  bit exp_fetch_last[$];
  cell_t exp_fetch_cell[$];
  longint unsigned exp_fetch_ar[$];
  int unsigned exp_fetch_len[$];

  // memory model
  typedef struct {
    longint unsigned ready_at;
    longint unsigned addr;
    int unsigned beats;
    bit grid;
  } burst_t;
  burst_t r_queue[2][$];
  int unsigned r_beat[2];

  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned printed;
  int unsigned aborts_done;
  int unsigned aborts_wanted;
  longint unsigned abort_since;
  int unsigned outstanding_grid;
  int unsigned max_outstanding;
  bit in_reset;

  task automatic fail(string msg);
    errors++;
    if (printed < 30) begin
      printed++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  function automatic void load_vectors();
    int fd;
    int n;
    int v[8];
    longint unsigned a;
    int unsigned idx;
    int unsigned b;
    int unsigned p;
    int unsigned l;
    int unsigned e;
    fd = $fopen("items.txt", "r");
    n = $fscanf(fd, "%d", item_count);
    for (int i = 0; i < item_count; i++) begin
      longint unsigned grid;
      n = $fscanf(fd, "%d %d %d %d %d %d %d %d", v[0], grid, v[2], v[3], v[4], v[5], v[6], v[7]);
      items[i] = '0;
      items[i].cell_id = cell_t'(v[0]);
      items[i].grid_addr = addr_t'(grid);
      items[i].stride = StrideW'(v[2]);
      items[i].ext_cp = v[3][0];
      items[i].shortened = v[4][0];
      items[i].slot = v[5][0];
      items[i].first_rb = RbW'(v[6]);
      items[i].num_rb = RbW'(v[7]);
      items[i].alloc = AllocW'(i);
      items[i].tag = tag_t'(i);
    end
    $fclose(fd);
    fd = $fopen("reads.txt", "r");
    n = $fscanf(fd, "%d", read_count);
    for (int i = 0; i < read_count; i++) begin
      n = $fscanf(fd, "%d %d %d", idx, a, b);
      read_item[i] = idx;
      read_addr[i] = a;
      read_beats[i] = b;
    end
    $fclose(fd);
    fd = $fopen("beats.txt", "r");
    n = $fscanf(fd, "%d", beat_count);
    for (int i = 0; i < beat_count; i++) begin
      n = $fscanf(fd, "%d %d %d %d", idx, a, p, l);
      beat_item[i] = idx;
      beat_addr[i] = a;
      beat_pass[i] = p;
      beat_last[i] = l[0];
    end
    $fclose(fd);
    fd = $fopen("errors.txt", "r");
    for (int i = 0; i < item_count; i++) begin
      n = $fscanf(fd, "%d %d %d", idx, a, e);
      error_addr[idx] = a;
      item_error[idx] = e[0];
    end
    $fclose(fd);
    for (int i = read_count; i > 0; i--) read_first[read_item[i-1]] = i - 1;
    for (int i = beat_count; i > 0; i--) beat_first[beat_item[i-1]] = i - 1;
  endfunction

  // watchdog limits from the vectors
  longint unsigned item_wait_limit;
  longint unsigned run_limit;

  function automatic void set_limits();
    longint unsigned dearest;
    longint unsigned total;
    for (int i = 0; i < item_count; i++) item_cost[i] = 0;
    for (int i = 0; i < read_count; i++) item_cost[read_item[i]] += MaxLatency;
    for (int i = 0; i < beat_count; i++) item_cost[beat_item[i]] += CyclesPerBeat;
    dearest = 0;
    total = 0;
    for (int i = 0; i < item_count; i++) begin
      if (item_cost[i] > dearest) dearest = item_cost[i];
      total += item_cost[i];
    end

    // With a queue of one, an offered item waits at most for the walk of the item ahead of the
    // queued one.
    item_wait_limit = dearest + QuietCycles;
    run_limit = total + longint'(item_count) * (MaxItemGap + 1) + longint'(aborts_wanted) * AbortCycles +
        QuietCycles;
  endfunction

  function automatic bit beat_error(longint unsigned addr);
    for (int i = 0; i < item_count; i++) if (item_error[i] && error_addr[i] == addr) return 1'b1;
    return 1'b0;
  endfunction

  // expectations of an item once it fires
  function automatic void expect_item(int unsigned index);
    cell_t cell_id;
    cell_id = items[index].cell_id;
    for (int i = read_first[index]; i < read_count && read_item[i] == index; i++) begin
      exp_reads.push_back('{item: index, addr: read_addr[i], beats: read_beats[i], cell_id: cell_id});
    end
    for (int i = beat_first[index]; i < beat_count && beat_item[i] == index; i++) begin
      exp_beat_t entry;
      entry = '{item: index, addr: beat_addr[i], pass: beat_pass[i], last: beat_last[i]};
      if (beat_pass[i] == 0) exp_data[cell_id].push_back(entry);
      else exp_dmrs[cell_id].push_back(entry);
    end
    exp_stat[cell_id].push_back(item_error[index]);
  endfunction

  function automatic void forget_cell(cell_t cell_id);
    exp_read_t kept[$];
    late_reads.delete();
    foreach (exp_reads[i]) begin
      if (exp_reads[i].cell_id == cell_id) late_reads.push_back(exp_reads[i]);
      else kept.push_back(exp_reads[i]);
    end
    exp_reads = kept;
    exp_dmrs[cell_id].delete();
    exp_data[cell_id].delete();
    exp_stat[cell_id].delete();
  endfunction

  // item source
  int unsigned next_item;
  int unsigned item_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      item.valid <= 1'b0;
      item_gap <= 0;
    end else if (item.fire) begin
      // an item that fires while its cell is aborting is dropped by the reader
      if (!ctl.abort[item.item.cell_id]) expect_item(next_item);
      next_item <= next_item + 1;
      item.valid <= 1'b0;
      item_gap <= $urandom_range(0, 3) == 0 ? $urandom_range(0, MaxItemGap) : $urandom_range(0, 30);
    end else if (item_gap != 0) begin
      item_gap <= item_gap - 1;
    end else if (!item.valid && next_item < item_count && !ctl.abort[items[next_item].cell_id]) begin
      item.valid <= 1'b1;
      item.item <= items[next_item];
    end else if (item.valid && ctl.abort[item.item.cell_id]) begin
      item.valid <= 1'b0;
    end
  end

  // Abort of cell_id 1 now and then, held until the reader lets go of the cell_id. The cell's
  // expectations are dropped at the next edge, when every checker sees the abort, so that a beat
  // taken at the edge that raises it is still checked.
  logic forget_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.abort <= '0;
      forget_pending <= 1'b0;
    end else if (forget_pending) begin
      forget_pending <= 1'b0;
      forget_cell(1);
    end else if (ctl.abort[1]) begin
      if (!ctl.rd_busy[1] && cycle > abort_since + 20) ctl.abort[1] <= 1'b0;
      if (cycle > abort_since + AbortCycles) begin
        fail("abort of cell_id 1 does not complete");
        ctl.abort[1] <= 1'b0;
      end
    end else if (aborts_done < aborts_wanted && next_item > 4 && $urandom_range(0, 6000) == 0) begin
      ctl.abort[1] <= 1'b1;
      abort_since <= cycle;
      aborts_done <= aborts_done + 1;
      forget_pending <= 1'b1;
    end
  end

  // host fetches
  int unsigned fetch_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch.req_valid <= 1'b0;
      fetch_gap <= 50;
    end else if (fetch.req_valid && fetch.req_ready) begin
      longint unsigned a;
      int unsigned left;
      a = fetch.req_addr;
      left = fetch.req_beats;
      for (int b = 0; b < fetch.req_beats; b++) begin
        exp_fetch.push_back(fetch.req_addr + 16 * b);
        exp_fetch_last.push_back(b == fetch.req_beats - 1);
        exp_fetch_cell.push_back(fetch.req_cell);
      end
      while (left != 0) begin
        int unsigned room;
        int unsigned take;
        room = (4096 - (a % 4096)) / 16;
        take = left < room ? left : room;
        exp_fetch_ar.push_back(a);
        exp_fetch_len.push_back(take);
        a += 16 * take;
        left -= take;
      end
      fetch.req_valid <= 1'b0;
      fetch_gap <= $urandom_range(0, 400);
    end else if (fetch_gap != 0) begin
      fetch_gap <= fetch_gap - 1;
    end else if (!fetch.req_valid && next_item < item_count) begin
      fetch.req_valid <= 1'b1;
      fetch.req_addr <= addr_t'({$urandom_range(0, 65535), 12'd0}) + addr_t'(
          $urandom_range(0, 1) ? 16 * $urandom_range(0, 255) : 4096 - 16 * $urandom_range(1, 8));
      fetch.req_beats <= FetchBeatsW'($urandom_range(1, 64));
      fetch.req_cell <= cell_t'($urandom_range(0, 1));
    end
  end

  always @(posedge clk) begin
    if (rst_n && fetch.rsp_valid) begin
      checks++;
      if (exp_fetch.size() == 0) begin
        fail("fetch beat not expected");
      end else begin
        longint unsigned a;
        a = exp_fetch.pop_front();
        if (fetch.rsp_data[39:0] != a[39:0]) fail($sformatf("fetch beat %h, expected %h", fetch.rsp_data[39:0], a));
        if (fetch.rsp_last != exp_fetch_last.pop_front()) fail("fetch last");
        if (fetch.rsp_cell != exp_fetch_cell.pop_front()) fail("fetch cell_id");
        if (fetch.rsp_error) fail("fetch error not injected");
      end
    end
  end

  // memory: address channel
  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      arready <= $urandom_range(0, 9) < 7;
      if (arvalid && arready) begin
        longint unsigned a;
        int unsigned beats;
        a = araddr;
        beats = arlen + 1;
        checks++;
        if ((a % 4096) + 16 * beats > 4096) fail($sformatf("burst at %h of %0d beats crosses 4 KB", a, beats));
        if (arsize != 3'd4 || arburst != 2'b01 || arcache != 4'b0011 || arlock || arprot != '0 || arqos != '0)
          fail("read attributes");
        if (arid == ReadIdGrid) begin
          if (exp_reads.size() != 0 && exp_reads[0].addr == a && exp_reads[0].beats == beats) begin
            void'(exp_reads.pop_front());
          end else if (late_reads.size() != 0 && late_reads[0].addr == a && late_reads[0].beats == beats
                       && cycle <= abort_since + 2) begin
            void'(late_reads.pop_front());
          end else begin
            fail($sformatf("grid read %h len %0d, expected %h len %0d", a, beats,
                           exp_reads.size() ? exp_reads[0].addr : 0, exp_reads.size() ? exp_reads[0].beats : 0));
          end
          outstanding_grid += beats;
          r_queue[0].push_back('{ready_at: cycle + $urandom_range(4, MaxLatency), addr: a, beats: beats, grid: 1'b1});
        end else begin
          if (exp_fetch_ar.size() == 0 || exp_fetch_ar[0] != a || exp_fetch_len[0] != beats) begin
            fail($sformatf("fetch read %h len %0d not expected", a, beats));
          end else begin
            void'(exp_fetch_ar.pop_front());
            void'(exp_fetch_len.pop_front());
          end
          r_queue[1].push_back('{ready_at: cycle + $urandom_range(4, MaxLatency), addr: a, beats: beats, grid: 1'b0});
        end
      end
    end
  end

  // memory: read data, the two IDs interleaved beat by beat
  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      r_beat <= '{0, 0};
    end else begin
      int pick;
      if (rvalid && rready) begin
        int id;
        id = rid;
        if (rlast) begin
          void'(r_queue[id].pop_front());
          r_beat[id] = 0;
        end else begin
          r_beat[id] = r_beat[id] + 1;
        end
      end
      pick = -1;
      if ($urandom_range(0, 9) < 8) begin
        bit ready0;
        bit ready1;
        ready0 = r_queue[0].size() != 0 && r_queue[0][0].ready_at <= cycle;
        ready1 = r_queue[1].size() != 0 && r_queue[1][0].ready_at <= cycle;
        if (ready0 && ready1) pick = $urandom_range(0, 1);
        else if (ready0) pick = 0;
        else if (ready1) pick = 1;
      end
      if (pick >= 0) begin
        longint unsigned a;
        a = r_queue[pick][0].addr + 16 * r_beat[pick];
        rvalid <= 1'b1;
        rid <= pick[0];
        rdata <= {88'd0, a[39:0]};
        rresp <= (pick == 0 && beat_error(a)) ? 2'b10 : 2'b00;
        rlast <= r_beat[pick] == r_queue[pick][0].beats - 1;
      end else begin
        rvalid <= 1'b0;
      end
    end
  end

  // consumers
  always @(posedge clk) begin
    if (!rst_n) begin
      dmrs.ready <= 1'b0;
      data.ready <= 1'b0;
      rdstat.ready <= 1'b0;
    end else begin
      dmrs.ready <= $urandom_range(0, 9) < 8;
      data.ready <= $urandom_range(0, 9) < 7;
      rdstat.ready <= $urandom_range(0, 9) < 5;
    end
  end

  task automatic check_beat(string name, logic [127:0] beat, logic [1:0] pass, logic last, cell_t cell_id,
                            bit is_data);
    exp_beat_t e;
    checks++;
    if (ctl.abort[cell_id]) return;
    if ((is_data ? exp_data[cell_id].size() : exp_dmrs[cell_id].size()) == 0) begin
      fail($sformatf("%s beat %h of cell %0d not expected", name, beat[39:0], cell_id));
      return;
    end
    e = is_data ? exp_data[cell_id].pop_front() : exp_dmrs[cell_id].pop_front();
    if (beat[39:0] != e.addr[39:0] || pass != 2'(e.pass) || last != e.last) begin
      fail($sformatf("%s beat %h pass %0d last %0d, expected %h pass %0d last %0d (item %0d)", name,
                     beat[39:0], pass, last, e.addr, e.pass, e.last, e.item));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (dmrs.valid && dmrs.ready) begin
        check_beat("dmrs", dmrs.data, dmrs.pass, dmrs.last, dmrs.cell_id, 1'b0);
        if (outstanding_grid > 0) outstanding_grid--;
      end
      if (data.valid && data.ready) begin
        check_beat("data", data.data, data.pass, data.last, data.cell_id, 1'b1);
        if (outstanding_grid > 0) outstanding_grid--;
      end
      if (rdstat.valid && rdstat.ready && !ctl.abort[rdstat.cell_id]) begin
        checks++;
        if (exp_stat[rdstat.cell_id].size() == 0) fail("read status not expected");
        else if (rdstat.error != exp_stat[rdstat.cell_id].pop_front())
          fail($sformatf("read status of cell_id %0d: error %0d", rdstat.cell_id, rdstat.error));
      end
    end
  end

  // outputs in the first cycle after reset
  always @(posedge clk) begin
    if (rst_n && in_reset) begin
      checks++;
      if (arvalid || rready || dmrs.valid || data.valid || rdstat.valid || fetch.rsp_valid)
        fail("valid or ready output high in the first cycle after reset");
    end
    in_reset <= !rst_n;
  end

  // cycle watchdogs
  longint unsigned item_wait;
  longint unsigned quiet;
  longint unsigned longest_item_wait;
  longint unsigned longest_quiet;

  function automatic bit work_pending();
    if (item.valid || ctl.rd_busy != '0 || exp_reads.size() != 0 || exp_fetch.size() != 0) return 1'b1;
    for (int c = 0; c < NumCells; c++) begin
      if (exp_dmrs[c].size() != 0 || exp_data[c].size() != 0 || exp_stat[c].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic watchdog(string msg);
    errors++;
    $display("ERROR cycle %0d: cycle watchdog: %s", cycle, msg);
    report();
    $fatal(1, "reader bench failed");
  endtask

  always @(posedge clk) begin
    if (cycle >= run_limit)
      watchdog($sformatf("reads not finished, %0d of %0d items fired, limit %0d cycles", next_item,
                         item_count, run_limit));
    if (!rst_n) begin
      item_wait = 0;
      quiet = 0;
    end else begin
      if (item.valid && !item.fire) item_wait++;
      else item_wait = 0;
      if (item_wait > longest_item_wait) longest_item_wait = item_wait;
      if (item_wait >= item_wait_limit)
        watchdog($sformatf("item %0d of cell_id %0d offered for %0d cycles and not taken", next_item,
                           item.item.cell_id, item_wait));

      if (!work_pending() || item.fire || (dmrs.valid && dmrs.ready) || (data.valid && data.ready) ||
          (rdstat.valid && rdstat.ready) || fetch.rsp_valid)
        quiet = 0;
      else quiet++;
      if (quiet > longest_quiet) longest_quiet = quiet;
      if (quiet >= QuietCycles)
        watchdog($sformatf("no item taken and no beat returned for %0d cycles with work pending (rd_busy %b)",
                           quiet, ctl.rd_busy));
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit all_done();
    if (next_item < item_count || exp_reads.size() != 0 || exp_fetch.size() != 0) return 1'b0;
    for (int c = 0; c < NumCells; c++) begin
      if (exp_dmrs[c].size() != 0 || exp_data[c].size() != 0 || exp_stat[c].size() != 0) return 1'b0;
    end
    return ctl.abort == '0 && ctl.rd_busy == '0;
  endfunction

  function automatic void report();
    $display("items %0d, aborts %0d, cycles %0d", item_count, aborts_done, cycle);
    $display("watchdogs: run %0d cycles, longest item wait %0d of %0d, longest quiet span %0d of %0d",
             run_limit, longest_item_wait, item_wait_limit, longest_quiet, QuietCycles);
    $display("%0d passed, %0d failed", checks, errors);
  endfunction

  initial begin
    int unsigned reset_at;
    load_vectors();
    if (!$value$plusargs("aborts=%d", aborts_wanted)) aborts_wanted = 3;
    set_limits();
    cycle = 0;
    next_item = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // a reset in mid-traffic, then the remaining items
    reset_at = item_count / 4;
    wait (next_item >= reset_at);
    repeat ($urandom_range(1, 300)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    exp_reads.delete();
    late_reads.delete();
    exp_fetch.delete();
    exp_fetch_last.delete();
    exp_fetch_cell.delete();
    exp_fetch_ar.delete();
    exp_fetch_len.delete();
    r_queue[0].delete();
    r_queue[1].delete();
    for (int c = 0; c < NumCells; c++) begin
      exp_dmrs[c].delete();
      exp_data[c].delete();
      exp_stat[c].delete();
    end
    @(posedge clk);
    rst_n <= 1'b1;

    while (!all_done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (ctl.rd_busy != '0) fail("reader busy when idle");
    report();
    if (errors != 0) $fatal(1, "reader bench failed");
    $finish;
  end

endmodule
