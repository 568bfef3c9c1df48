module ykp_ul_ctl_tb;
  import ykp_ul_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  logic psel = 0, penable = 0, pwrite = 0;
  logic [11:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [ 3:0] pstrb = 4'hf;
  logic [31:0] prdata;
  logic pready, pslverr;
  logic [1:0] irq;

  ykp_ul_fetch_if fetch ();
  ykp_ul_desc_if desc ();
  ykp_ul_alloc_if alloc ();
  ykp_ul_item_if item ();
  ykp_ul_note_if note ();
  ykp_ul_ctl_if ctl ();
  ykp_ul_evt_if evt ();

  ykp_ul_host u_host (
      .clk,
      .rst_n,
      .psel,
      .penable,
      .pwrite,
      .paddr,
      .pwdata,
      .pstrb,
      .pprot(3'd0),
      .prdata,
      .pready,
      .pslverr,
      .fetch(fetch.host),
      .desc (desc.host),
      .alloc(alloc.host),
      .ctl  (ctl.host),
      .evt  (evt.host),
      .irq
  );
  ykp_ul_sched u_sched (
      .clk,
      .rst_n,
      .desc (desc.sched),
      .alloc(alloc.sched),
      .item (item.sched),
      .note (note.sched),
      .ctl  (ctl.sched)
  );

  // other units idle
  assign ctl.rd_busy = '0;
  assign ctl.ref_busy = '0;
  assign ctl.chest_busy = '0;
  assign ctl.mmse_busy = '0;
  assign ctl.eq_busy = '0;
  logic [1:0] wr_busy_tb = '0;
  assign ctl.wr_busy = wr_busy_tb;
  assign ctl.rring_wr = '0;
  assign evt.item_done = item.fire ? (2'b01 << item.item.cell_id) : 2'b00;
  assign evt.summary_written = '0;
  assign evt.desc_error = '0;
  assign evt.alloc_error = '0;
  assign evt.read_error = '0;
  assign evt.write_error = '0;
  assign evt.expired = '0;
  assign evt.dropped = '0;
  assign evt.report_error = '0;

  // memory
  logic [127:0] mem[logic [35:0]];
  logic [39:0] err_addr[$];

  function automatic logic [127:0] rd_mem(logic [39:0] a);
    if (mem.exists(a[39:4])) return mem[a[39:4]];
    return '0;
  endfunction

  // fetch reader model
  typedef struct {
    logic [39:0] addr;
    int beats;
    logic cell_id;
  } req_t;
  req_t reqs[$];
  int rd_stall = 30;
  always_ff @(posedge clk) fetch.req_ready <= rst_n && ($urandom % 100 >= rd_stall);
  always @(posedge clk) begin
    if (!rst_n) begin
      reqs.delete();
    end else if (fetch.req_valid && fetch.req_ready) begin
      req_t r;
      r.addr = fetch.req_addr;
      r.beats = fetch.req_beats;
      r.cell_id = fetch.req_cell;
      reqs.push_back(r);
    end
  end
  initial begin
    fetch.rsp_valid = 0;
    forever begin
      @(posedge clk);
      fetch.rsp_valid <= 0;
      if (reqs.size() > 0) begin
        req_t r;
        r = reqs.pop_front();
        repeat ($urandom % 20) @(posedge clk);
        for (int i = 0; i < r.beats && rst_n; i++) begin
          logic [39:0] a;
          a = r.addr + 16 * i;
          while ($urandom % 4 == 0) begin
            fetch.rsp_valid <= 0;
            @(posedge clk);
          end
          if (!rst_n) break;
          fetch.rsp_valid <= 1;
          fetch.rsp_data  <= rd_mem(a);
          fetch.rsp_cell  <= r.cell_id;
          fetch.rsp_last  <= i == r.beats - 1;
          fetch.rsp_error <= 0;
          foreach (err_addr[k]) if (err_addr[k] == a) fetch.rsp_error <= 1;
          @(posedge clk);
        end
        fetch.rsp_valid <= 0;
      end
    end
  end

  // pipeline and writer models with random readiness
  int   pipe_stall = 50;
  logic pipe_ready;
  always_ff @(posedge clk) pipe_ready <= ($urandom % 100 >= pipe_stall);
  assign item.rd_ready = pipe_ready;
  assign item.ref_ready = pipe_ready;
  assign item.chest_ready = pipe_ready;
  assign item.mmse_ready = pipe_ready;
  assign item.eq_ready = pipe_ready;
  assign item.wr_ready = pipe_ready;
  int   note_stall = 50;
  logic note_ready;
  always_ff @(posedge clk) note_ready <= ($urandom % 100 >= note_stall);
  assign note.ready = note_ready;

  // observed entries per cell
  typedef struct {
    int kind;
    int tag;
    int alloc;
    int slot;
    int status;
    int completed;
    int expired;
    int invalid;
    int aborted;
    int index;
    int rb;
  } ev_t;
  ev_t evs[2][$];
  string seen[2][$];
  int fired_rb[2];
  always @(posedge clk) begin
    if (rst_n && item.fire) begin
      item_t it;
      it = item.item;
      seen[it.cell_id].push_back($sformatf(
                                 "I t%0d a%0d s%0d rb%0d f%0d o%h nf%0h",
                                 it.tag,
                                 it.alloc,
                                 it.slot,
                                 it.num_rb,
                                 it.first_rb,
                                 it.occ_neg,
                                 it.noise_floor
                                 ));
      fired_rb[it.cell_id] += it.num_rb;
      evs[it.cell_id].push_back('{0, it.tag, it.alloc, it.slot, 0, 0, 0, 0, 0, 0, it.num_rb});
    end
    if (rst_n && note.valid && note.ready) begin
      note_t n;
      n = note.note;
      evs[n.cell_id].push_back('{n.kind == NoteSkip ? 1 : n.kind == NoteSummary ? 2 : 3, n.tag,
                               n.alloc, n.slot, n.status, n.completed, n.expired, n.invalid,
                               n.aborted, n.desc_index, 0});
      case (n.kind)
        NoteSkip:
        seen[n.cell_id].push_back($sformatf(
                                  "K t%0d a%0d s%0d st%0h", n.tag, n.alloc, n.slot, n.status));
        NoteSummary:
        seen[n.cell_id].push_back($sformatf(
                                  "S t%0d st%0h c%0d e%0d i%0d x%0d d%0d",
                                  n.tag,
                                  n.status,
                                  n.completed,
                                  n.expired,
                                  n.invalid,
                                  n.aborted,
                                  n.desc_index
                                  ));
        default: seen[n.cell_id].push_back($sformatf("E t%0d d%0d", n.tag, n.desc_index));
      endcase
    end
  end

  // apb
  task automatic apb_write(logic [11:0] a, logic [31:0] d);
    @(posedge clk);
    psel <= 1;
    pwrite <= 1;
    paddr <= a;
    pwdata <= d;
    penable <= 0;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
  endtask
  task automatic apb_read(logic [11:0] a, output logic [31:0] d, output logic err);
    @(posedge clk);
    psel <= 1;
    pwrite <= 0;
    paddr <= a;
    penable <= 0;
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    d   = prdata;
    err = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  int errors = 0;
  int checks = 0;
  task automatic check(bit cond, string msg);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, msg);
    end
  endtask

  // descriptor and allocation builders
  function automatic logic [127:0] make_desc(logic [39:0] grid, logic [23:0] stride,
                                             logic [39:0] table_addr, int count, int cp, int tag);
    logic [127:0] d;
    d = '0;
    d[39:0] = grid;
    d[63:40] = stride;
    d[103:64] = table_addr;
    d[108:104] = 5'(count);
    d[110:109] = 2'(cp);
    d[127:112] = 16'(tag);
    return d;
  endfunction

  function automatic logic [511:0] make_alloc(int n, int l, int g, int s, int rb0, int rb1,
                                              logic [15:0] shifts, int occ);
    logic [511:0] a;
    a = '0;
    a[39:0] = 40'h10_0000;
    a[79:40] = 40'h20_0000;
    a[119:80] = 40'h30_0000;
    a[167:128] = 40'h40_0000;
    a[174:168] = 7'(n);
    a[178:176] = 3'(l);
    a[182:180] = 3'(g);
    a[187:184] = 4'(s);
    a[195:192] = 4'(occ);
    for (int k = 0; k < 2; k++) begin
      a[256+128*k+:7] = 7'(k ? rb1 : rb0);
      a[256+128*k+16+:16] = shifts;
      a[256+128*k+32+:11] = 11'd1;
      a[256+128*k+48+:11] = 11'(n >= 3 ? 12 * n - 1 : 0);
    end
    return a;
  endfunction

  task automatic put_alloc(logic [39:0] base, int idx, logic [511:0] a);
    for (int w = 0; w < 4; w++) mem[(base+64*idx+16*w)>>4] = a[128*w+:128];
  endtask


  // random allocation record, mostly valid with an occasional broken rule
  function automatic logic [511:0] random_alloc();
    logic [511:0] a;
    int n, l, g, sm, defect;
    int gs[5] = '{1, 2, 3, 4, 6};
    a = '0;
    defect = ($urandom % 4 == 0) ? 1 + $urandom % 12 : 0;
    n = 1 + $urandom % 100;
    g = gs[$urandom%5];
    l = 1 + $urandom % g;
    if (l > 4) l = 4;
    sm = 3 + 2 * ($urandom % 7);
    case (defect)
      1: n = ($urandom % 2) ? 0 : 101 + $urandom % 27;
      2: l = ($urandom % 2) ? 0 : 5 + $urandom % 3;
      3: g = ($urandom % 2) ? 0 : (($urandom % 2) ? 5 : 7);
      4: l = (g < 4) ? g + 1 : l;
      5: sm = ($urandom % 2) ? 2 * ($urandom % 8) : 1;
      default: ;
    endcase
    for (int k = 0; k < 4; k++) begin
      logic [39:0] addr = 40'h100000 * (k + 1) + 16 * ($urandom % 1000);
      if (defect == 6 && k == $urandom % 4) addr[3:0] = 4'(1 + $urandom % 15);
      if (k < 3) a[40*k+:40] = addr;
      else a[128+:40] = addr;
    end
    a[168+:7] = 7'(n);
    a[176+:3] = 3'(l);
    a[180+:3] = 3'(g);
    a[184+:4] = 4'(sm);
    a[188] = 1'($urandom);
    a[192+:4] = 4'($urandom);
    for (int s = 0; s < 2; s++) begin
      int base = 256 + 128 * s;
      int step = (g >= 1 && g <= 6 && 12 % g == 0) ? 12 / g : 1;
      int first = (n <= 100) ? $urandom % (101 - n) : 0;
      int start = $urandom % 12;
      int m = 12 * n;
      int nzc = (m > 31) ? 31 + $urandom % (m - 31) : 2;
      int q = 1 + $urandom % (nzc - 1);
      if (defect == 7 && s == $urandom % 2) first = 101 - n + $urandom % 10;
      if (defect == 8 && n >= 3 && s == $urandom % 2) q = ($urandom % 2) ? 0 : nzc + $urandom % 3;
      if (defect == 9 && n >= 3 && s == $urandom % 2) begin
        nzc = ($urandom % 2) ? m + $urandom % 5 : 2 + $urandom % 29;
        q = 1;
      end
      a[base+:7] = 7'(first);
      for (int k = 0; k < 4; k++) begin
        int sh = (start + step * k) % 12;
        if (defect == 10 && k == $urandom % 4) sh = 12 + $urandom % 4;
        if (defect == 11 && k == 1) sh = (start + 1 + $urandom % 11) % 12;
        if (defect == 12 && k == 2) sh = start;
        a[base+16+4*k+:4] = 4'(sh);
      end
      a[base+32+:11] = 11'(q);
      a[base+48+:11] = 11'(nzc);
      a[base+64+:48] = {$urandom, $urandom};
    end
    return a;
  endfunction

  // the allocation rules, written from the specification
  function automatic bit alloc_valid(logic [511:0] a);
    int n = a[168+:7];
    int l = a[176+:3];
    int g = a[180+:3];
    int sm = a[184+:4];
    if (n == 0 || n > 100) return 0;
    if (l == 0 || l > 4) return 0;
    if (!(g inside {1, 2, 3, 4, 6})) return 0;
    if (l > g) return 0;
    if (sm % 2 == 0 || sm < 3 || sm > 15) return 0;
    for (int k = 0; k < l; k++) begin
      logic [39:0] addr = (k < 3) ? a[40*k+:40] : a[128+:40];
      if (addr % 16 != 0) return 0;
    end
    for (int s = 0; s < 2; s++) begin
      int base = 256 + 128 * s;
      int first = a[base+:7];
      int q = a[base+32+:11];
      int nzc = a[base+48+:11];
      if (first + n > 100) return 0;
      for (int k = 0; k < l; k++) if (a[base+16+4*k+:4] > 11) return 0;
      for (int k = 0; k < l; k++) begin
        for (int j = k + 1; j < l; j++) begin
          int d = (int'(a[base+16+4*k+:4]) - int'(a[base+16+4*j+:4]) + 12) % 12;
          if (d == 0 || d % (12 / g) != 0) return 0;
        end
      end
      if (n >= 3 && (q == 0 || q >= nzc || nzc < 31 || nzc >= 12 * n)) return 0;
    end
    return 1;
  endfunction

  // expected entries
  string want[2][$];
  task automatic expect_desc(int c, int tag, int count, bit valid[], int rb[], int rb1[], int occ[],
                             int index, int nf);
    int done = 0, inval = 0;
    for (int a = 0; a < count; a++) begin
      for (int s = 0; s < 2; s++) begin
        if (valid[a]) begin
          want[c].push_back($sformatf(
                            "I t%0d a%0d s%0d rb%0d f%0d o%h nf%0h",
                            tag,
                            a,
                            s,
                            rb[a],
                            s ? rb1[a] : 0,
                            s ? 4'(occ[a]) : 4'(0),
                            nf
                            ));
          done++;
        end else begin
          want[c].push_back($sformatf("K t%0d a%0d s%0d st1", tag, a, s));
          inval++;
        end
      end
    end
    want[c].push_back($sformatf("S t%0d st0 c%0d e0 i%0d x0 d%0d", tag, done, inval, index));
  endtask

  task automatic compare(int c);
    check(seen[c].size() == want[c].size(), $sformatf(
          "cell %0d: %0d entries, expected %0d", c, seen[c].size(), want[c].size()));
    for (int k = 0; k < want[c].size() && k < seen[c].size(); k++) begin
      check(seen[c][k] == want[c][k], $sformatf(
            "cell %0d entry %0d: '%s' expected '%s'", c, k, seen[c][k], want[c][k]));
    end
  endtask

  task automatic wait_idle(int limit);
    int n = 0;
    while (n < limit && (ctl.sched_busy != 0 || u_host.fetch_busy != 0 || u_host.held != 0)) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "timeout waiting for idle");
  endtask

  logic [31:0] rdata;
  logic rerr;

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    // register basics
    apb_read(12'h000, rdata, rerr);
    check(rdata == 32'h594B5501 && !rerr, "ID");
    apb_read(12'h002, rdata, rerr);
    check(rerr && rdata == 0, "misaligned error");
    apb_read(12'h164, rdata, rerr);
    check(rerr, "unlisted error");
    apb_read(12'h138, rdata, rerr);
    check(rdata == 80000 && !rerr, "budget reset");
    apb_read(12'h23C, rdata, rerr);
    check(rdata == 1, "weight reset");
    apb_read(12'h140, rdata, rerr);
    check(rdata == 32'h100, "noise floor reset");
    apb_write(12'h110, 32'hFFFF_FFFF);
    apb_read(12'h110, rdata, rerr);
    check(rdata == 32'hFFFF_FFF0, "dring base lo mask");
    apb_write(12'h110, 32'h0);
    apb_write(12'h104, 32'hFF);
    apb_read(12'h104, rdata, rerr);
    check(rdata == 0 && !rerr, "status read only");

    // descriptor rings of both cells
    for (int c = 0; c < 2; c++) begin
      apb_write(12'h110 + 12'h100 * c, 32'h1000 * (c + 1));
      apb_write(12'h118 + 12'h100 * c, 3);
      apb_write(12'h140 + 12'h100 * c, 32'h200 + c);
    end
    apb_write(12'h23C, 2);

    // cell 0 descriptors
    begin
      bit v  [] = '{1, 0, 1};
      int rb [] = '{4, 8, 100};
      int rb1[] = '{10, 0, 0};
      int occ[] = '{4'b0011, 0, 4'b1111};
      put_alloc(40'h10000, 0, make_alloc(4, 2, 2, 3, 0, 10, 16'h0060, 4'b0011));
      put_alloc(40'h10000, 1, make_alloc(8, 3, 2, 3, 0, 0, 16'h0000, 0));
      put_alloc(40'h10000, 2, make_alloc(100, 4, 4, 5, 0, 0, 16'h9360, 4'b1111));
      mem[(40'h1000+0)>>4] = make_desc(40'h50000, 24'd19200, 40'h10000, 3, 0, 11);
      expect_desc(0, 11, 3, v, rb, rb1, occ, 0, 32'h200);
    end
    mem[(40'h1000+16)>>4] = make_desc(40'h50008, 24'd19200, 40'h10000, 3, 0, 12);
    want[0].push_back("E t12 d1");
    begin
      bit v  [] = '{1};
      int rb [] = '{2};
      int rb1[] = '{5};
      int occ[] = '{0};
      put_alloc(40'h10400, 0, make_alloc(2, 1, 1, 15, 0, 5, 16'h0000, 0));
      mem[(40'h1000+32)>>4] = make_desc(40'h50000, 24'd20000, 40'h10400, 1, 1, 13);
      expect_desc(0, 13, 1, v, rb, rb1, occ, 2, 32'h200);
    end

    // cell 1 tables across a 4 KB line
    for (int d = 0; d < 2; d++) begin
      bit v  [] = new[16];
      int rb [] = new[16];
      int rb1[] = new[16];
      int occ[] = new[16];
      for (int a = 0; a < 16; a++) begin
        rb[a]  = 1 + (a * 7 + d) % 24;
        rb1[a] = (a * 3) % 50;
        occ[a] = 0;
        v[a]   = (a % 5) != 3;
        put_alloc(40'h20fc0 + 40'h1000 * d, a, make_alloc(
                  rb[a], 1, 1, 3, 0, rb1[a], v[a] ? 16'h0 : 16'h000c, 0));
      end
      mem[(40'h2000+16*d)>>4] =
          make_desc(40'h60000, 24'd19200, 40'h20fc0 + 40'h1000 * d, 16, 0, 20 + d);
      expect_desc(1, 20 + d, 16, v, rb, rb1, occ, d, 32'h201);
    end

    apb_write(12'h11C, 3);
    apb_write(12'h21C, 2);
    apb_write(12'h100, 1);
    apb_write(12'h200, 1);
    repeat (50) @(posedge clk);
    wait_idle(20000);
    compare(0);
    compare(1);
    apb_read(12'h120, rdata, rerr);
    check(rdata == 3, "cell 0 cons");
    apb_read(12'h220, rdata, rerr);
    check(rdata == 2, "cell 1 cons");
    apb_read(12'h144, rdata, rerr);
    check(rdata == 6, $sformatf("cell 0 items counted %0d", rdata));

    // budget of zero
    for (int c = 0; c < 2; c++) begin
      seen[c].delete();
      want[c].delete();
    end
    apb_write(12'h138, 0);
    mem[(40'h1000+48)>>4] = make_desc(40'h50000, 24'd19200, 40'h10000, 3, 0, 14);
    apb_write(12'h11C, 4);
    repeat (20) @(posedge clk);
    wait_idle(20000);
    want[0].push_back("K t14 a0 s0 st8");
    want[0].push_back("K t14 a0 s1 st8");
    want[0].push_back("K t14 a1 s0 st1");
    want[0].push_back("K t14 a1 s1 st1");
    want[0].push_back("K t14 a2 s0 st8");
    want[0].push_back("K t14 a2 s1 st8");
    want[0].push_back("S t14 st8 c0 e4 i2 x0 d3");
    compare(0);
    apb_write(12'h138, 80000);

    // fetch read error
    seen[0].delete();
    want[0].delete();
    seen[1].delete();
    want[1].delete();
    err_addr.push_back(40'h20fc0 + 40'h1000 * 2 + 64 + 16);
    for (int a = 0; a < 4; a++)
    put_alloc(40'h22fc0, a, make_alloc(50, 2, 4, 7, 50, 0, 16'h0030, 0));
    mem[(40'h2000+32)>>4] = make_desc(40'h60000, 24'd19200, 40'h20fc0 + 40'h1000 * 2, 4, 0, 30);
    apb_write(12'h20C, 6'h3f);
    apb_write(12'h21C, 3);
    repeat (20) @(posedge clk);
    wait_idle(20000);
    apb_read(12'h204, rdata, rerr);
    check(rdata[2] && !rdata[0], $sformatf("fetch error status %h", rdata));
    apb_read(12'h220, rdata, rerr);
    check(rdata == 2, "cons after error");
    apb_read(12'h208, rdata, rerr);
    check(rdata[2], "irq status fetch error");
    check(irq[1], "irq line");
    apb_write(12'h208, 32'h4);
    apb_read(12'h208, rdata, rerr);
    check(!rdata[2], "irq cleared");
    check(seen[1].size() == 0, "no entries after fetch error");
    err_addr.delete();

    // abort in mid-descriptor
    pipe_stall = 99;
    seen[0].delete();
    want[0].delete();
    apb_write(12'h200, 1);
    repeat (150) @(posedge clk);
    wr_busy_tb[1] <= 1;
    apb_write(12'h200, 2);
    apb_read(12'h200, rdata, rerr);
    check(rdata == 2, $sformatf("abort reads 1, ctrl %h", rdata));
    repeat (200) @(posedge clk);
    apb_read(12'h200, rdata, rerr);
    check(rdata == 2, "abort held while the writer is busy");
    wr_busy_tb[1] <= 0;
    repeat (20) @(posedge clk);
    apb_read(12'h200, rdata, rerr);
    check(rdata == 0, $sformatf("abort done, ctrl %h", rdata));
    apb_read(12'h208, rdata, rerr);
    check(rdata[5], "abort done irq");
    begin
      string last;
      last = seen[1][seen[1].size()-1];
      check(last.substr(0, 9) == "S t30 st10", $sformatf("aborted summary '%s'", last));
    end


    // random traffic with stalls, expiry and aborts
    begin
      int ndesc = 12;
      int cons[2];
      int tags[2][$];
      int counts[int];
      bit descbad[int];
      bit allocok[int][int];
      int dindex[int];
      int alloc_total = 0;
      int alloc_good = 0;
      pipe_stall = 85;
      note_stall = 60;
      rd_stall   = 50;
      for (int c = 0; c < 2; c++) evs[c].delete();
      apb_write(12'h200, 1);
      apb_write(12'h138, 20'd3000);
      apb_write(12'h238, 20'd150);
      for (int c = 0; c < 2; c++) begin
        apb_read(12'h120 + 12'h100 * c, rdata, rerr);
        cons[c] = rdata;
        apb_write(12'h118 + 12'h100 * c, 4);
        for (int k = 0; k < ndesc; k++) begin
          automatic int tag = 100 + 50 * c + k;
          automatic int count = 1 + $urandom % 16;
          automatic
          logic [39:0]
          tbl = 40'h100000 + 40'h40000 * c + 40'h2000 * k + 64 * ($urandom % 64);
          automatic int bad = ($urandom % 10 == 0);
          automatic int idx = (cons[c] + k) % 65536;
          tags[c].push_back(tag);
          counts[tag]  = count;
          descbad[tag] = bad;
          dindex[tag]  = idx;
          for (int a = 0; a < count; a++) begin
            automatic logic [511:0] rec = random_alloc();
            allocok[tag][a] = alloc_valid(rec);
            put_alloc(tbl, a, rec);
            alloc_total++;
            alloc_good += allocok[tag][a];
          end
          mem[(40'h1000*(c+1)+16*(idx%16))>>4] =
              make_desc(40'h50000, 24'd19200, tbl, bad ? 0 : count, 0, tag);
        end
        apb_write(12'h11C + 12'h100 * c, (cons[c] + ndesc) % 65536);
      end
      $display("random allocations: %0d of %0d valid", alloc_good, alloc_total);
      for (int k = 0; k < 4; k++) begin
        automatic int c = k % 2;
        repeat (100 + $urandom % 700) @(posedge clk);
        apb_write(12'h144 + 12'h100 * (1 - c), 0);
        apb_write(12'h100 + 12'h100 * c, 2);
        repeat (2) @(posedge clk);
        while (ctl.abort[c]) @(posedge clk);
        apb_read(12'h108 + 12'h100 * c, rdata, rerr);
        check(rdata[5], "abort done flag");
        apb_write(12'h108 + 12'h100 * c, 32'h20);
        apb_write(12'h100 + 12'h100 * c, 1);
      end
      repeat (50) @(posedge clk);
      wait_idle(400000);
      apb_read(12'h120, rdata, rerr);
      check(rdata == (cons[0] + ndesc) % 65536, "random cell 0 consumed all");
      apb_read(12'h220, rdata, rerr);
      check(rdata == (cons[1] + ndesc) % 65536, "random cell 1 consumed all");

      // per-descriptor structure
      for (int c = 0; c < 2; c++) begin
        automatic int p = 0;
        automatic int aborted_seen = 0;
        automatic int expired_seen = 0;
        foreach (tags[c][k]) begin
          automatic int tag = tags[c][k];
          automatic int items = 0;
          automatic int inval = 0;
          automatic int expd = 0;
          automatic int next_key = 0;
          automatic bit ran_out = 0;
          if (p >= evs[c].size()) begin
            check(0, $sformatf("cell %0d: tag %0d missing", c, tag));
            break;
          end
          if (descbad[tag]) begin
            check(evs[c][p].kind == 3 && evs[c][p].tag == tag && evs[c][p].index == dindex[tag],
                  $sformatf("cell %0d: desc error for tag %0d", c, tag));
            p++;
            continue;
          end
          while (p < evs[c].size() && evs[c][p].kind < 2) begin
            automatic ev_t e = evs[c][p];
            automatic int  a = e.alloc;
            check(e.tag == tag && e.alloc * 2 + e.slot == next_key, $sformatf(
                  "cell %0d tag %0d: entry key %0d/%0d expected %0d",
                  c,
                  tag,
                  e.alloc,
                  e.slot,
                  next_key
                  ));
            if (e.kind == 0) begin
              check(allocok[tag][a] && !ran_out, $sformatf(
                    "cell %0d tag %0d: bad item a%0d", c, tag, a));
              items++;
            end else if (e.status == 1) begin
              check(!allocok[tag][a], $sformatf("cell %0d tag %0d: bad invalid skip a%0d", c, tag, a
                    ));
              inval++;
            end else begin
              check(e.status == 8 && allocok[tag][a], $sformatf("cell %0d tag %0d: bad skip", c, tag
                    ));
              ran_out = 1;
              expd++;
            end
            next_key++;
            p++;
          end
          if (p >= evs[c].size()) begin
            check(0, $sformatf("cell %0d: summary of tag %0d missing", c, tag));
            break;
          end
          begin
            automatic ev_t e = evs[c][p];
            check(e.kind == 2 && e.tag == tag && e.index == dindex[tag], $sformatf(
                  "cell %0d: summary for tag %0d", c, tag));
            check(
                e.completed == items && e.invalid == inval && e.expired == expd
                  && e.aborted == 2 * counts[tag] - next_key,
                $sformatf(
                "cell %0d tag %0d: counts %0d %0d %0d %0d",
                c,
                tag,
                e.completed,
                e.expired,
                e.invalid,
                e.aborted
                ));
            check(e.status[3] == (expd > 0), $sformatf("cell %0d tag %0d: expired bit", c, tag));
            check(e.status[4] || next_key == 2 * counts[tag], $sformatf(
                  "cell %0d tag %0d: short without abort", c, tag));
            if (e.status[4]) aborted_seen++;
            if (expd > 0) expired_seen++;
            p++;
          end
        end
        check(p == evs[c].size(), $sformatf("cell %0d: %0d extra entries", c, evs[c].size() - p));
        $display("random cell %0d: %0d entries, %0d aborted and %0d expired summaries", c,
                 evs[c].size(), aborted_seen, expired_seen);
      end
    end

    // shares at weights 1 and 3
    begin
      int cons[2];
      int rb_at_start[2];
      int window_rb[2];
      pipe_stall = 70;
      note_stall = 0;
      apb_write(12'h138, 20'hFFFFF);
      apb_write(12'h238, 20'hFFFFF);
      apb_write(12'h13C, 1);
      apb_write(12'h23C, 3);
      for (int c = 0; c < 2; c++) begin
        apb_read(12'h120 + 12'h100 * c, rdata, rerr);
        cons[c] = rdata;
        for (int k = 0; k < 8; k++) begin
          automatic logic [39:0] tbl = 40'h200000 + 40'h40000 * c + 40'h1000 * k;
          automatic int idx = (cons[c] + k) % 65536;
          for (int a = 0; a < 16; a++) put_alloc(tbl, a, make_alloc(10, 1, 2, 3, 0, 0, 16'h0, 0));
          mem[(40'h1000*(c+1)+16*(idx%16))>>4] =
              make_desc(40'h50000, 24'd19200, tbl, 16, 0, 200 + k);
        end
      end
      for (int c = 0; c < 2; c++) apb_write(12'h11C + 12'h100 * c, (cons[c] + 8) % 65536);
      repeat (300) @(posedge clk);
      rb_at_start = fired_rb;
      while (fired_rb[0] - rb_at_start[0] < 1500 && fired_rb[1] - rb_at_start[1] < 1500) begin
        @(posedge clk);
      end
      window_rb[0] = fired_rb[0] - rb_at_start[0];
      window_rb[1] = fired_rb[1] - rb_at_start[1];
      $display("shares at weights 1 and 3: %0d and %0d resource blocks", window_rb[0],
               window_rb[1]);
      check(window_rb[1] >= 2 * window_rb[0] && window_rb[0] >= 300, "weighted shares");
      wait_idle(400000);
    end

    // reset in mid-traffic, then an access in the first cycle after it
    begin
      int cons1;
      pipe_stall = 90;
      apb_read(12'h220, rdata, rerr);
      cons1 = rdata;
      for (int k = 0; k < 4; k++) begin
        automatic int idx = (cons1 + k) % 65536;
        mem[(40'h2000+16*(idx%16))>>4] =
            make_desc(40'h60000, 24'd19200, 40'h200000, 16, 0, 300 + k);
      end
      apb_write(12'h21C, (cons1 + 4) % 65536);
      repeat (300) @(posedge clk);
      check(ctl.sched_busy[1], "traffic before reset");
      rst_n <= 0;
      repeat (3) @(posedge clk);
      for (int c = 0; c < 2; c++) begin
        seen[c].delete();
        want[c].delete();
        evs[c].delete();
      end
      rst_n <= 1;
      psel <= 1;
      pwrite <= 0;
      paddr <= 12'h000;
      penable <= 0;
      @(posedge clk);
      penable <= 1;
      @(posedge clk);
      check(prdata == 32'h594B5501 && !pslverr, "read in the first cycle after reset");
      psel <= 0;
      penable <= 0;
      check(!item.valid && !note.valid && !fetch.req_valid && ctl.sched_busy == 0,
            "idle after reset");
      apb_read(12'h220, rdata, rerr);
      check(rdata == 0, "cons after reset");
      apb_read(12'h238, rdata, rerr);
      check(rdata == 80000, "budget after reset");
      apb_read(12'h200, rdata, rerr);
      check(rdata == 0, "ctrl after reset");
      begin
        bit v  [] = '{1, 1};
        int rb [] = '{10, 10};
        int rb1[] = '{0, 0};
        int occ[] = '{0, 0};
        apb_write(12'h210, 32'h2000);
        apb_write(12'h218, 4);
        mem[40'h2000>>4] = make_desc(40'h60000, 24'd19200, 40'h200000, 2, 0, 400);
        expect_desc(1, 400, 2, v, rb, rb1, occ, 0, 32'h100);
        apb_write(12'h21C, 1);
        apb_write(12'h200, 1);
        repeat (20) @(posedge clk);
        wait_idle(20000);
        compare(1);
      end
    end

    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "ykp_ul_ctl_tb failed");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "cycle watchdog");
  end

endmodule
