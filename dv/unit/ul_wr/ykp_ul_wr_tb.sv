module ykp_ul_wr_tb;
  timeunit 1ns; timeprecision 1ps;
  import ykp_ul_pkg::*;

  localparam int unsigned MaxEvents = 4096;
  localparam int unsigned MaxBursts = 8;
  localparam longint unsigned TimeoutCycles = 3000000;
  localparam longint unsigned RingBase0 = 64'h10_0000_0000;
  localparam longint unsigned RingBase1 = 64'h20_0000_0000;
  localparam longint unsigned OutBase = 64'h01_0000_0000;

  logic clk;
  logic rst_n;

  logic [0:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [0:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  ykp_ul_item_if item ();
  ykp_ul_note_if note ();
  ykp_ul_out_if out ();
  ykp_ul_est_if est ();
  ykp_ul_gain_if gain ();
  ykp_ul_rdstat_if rdstat ();
  ykp_ul_ctl_if ctl ();
  ykp_ul_evt_if evt ();

  ykp_ul_wr u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awlock (awlock),
      .awcache(awcache),
      .awprot (awprot),
      .awqos  (awqos),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .item   (item.wr),
      .note   (note.wr),
      .out    (out.wr),
      .est    (est.wr),
      .gain   (gain.wr),
      .rdstat (rdstat.wr),
      .ctl    (ctl.wr),
      .evt    (evt.wr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign item.rd_ready = 1'b1;
  assign item.ref_ready = 1'b1;
  assign item.chest_ready = 1'b1;
  assign item.mmse_ready = 1'b1;
  assign item.eq_ready = 1'b1;

  // settings
  int unsigned event_count;
  int unsigned ring_log2;
  int unsigned out_error_pct;
  int unsigned rec_error_pct;
  int unsigned aborts_wanted;

  // script of entries, each cell_id's in order
  typedef enum int {
    EvItem,
    EvSkip,
    EvSummary,
    EvDescError
  } ev_kind_e;
  ev_kind_e ev_kind[MaxEvents];
  note_t ev_note[MaxEvents];
  est_t ev_est[MaxEvents];
  logic [MaxLayers-1:0][GainW-1:0] ev_gain[MaxEvents];
  bit ev_rd_error[MaxEvents];
  int unsigned ev_bursts[MaxEvents];
  longint unsigned ev_burst_addr[MaxEvents][MaxBursts];
  int unsigned ev_burst_beats[MaxEvents][MaxBursts];
  int unsigned ev_seq[MaxEvents];
  bit ev_wr_error[MaxEvents];
  bit ev_abortable[MaxEvents];
  int unsigned ev_answered[MaxEvents];
  int unsigned ev_pieces[MaxEvents];
  int unsigned cell_events[NumCells][$];

  longint unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned printed;

  function automatic void fail(string msg);
    errors++;
    if (printed < 30) begin
      printed++;
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic logic [127:0] out_beat(int unsigned index, int unsigned burst, int unsigned beat);
    return {32'(index), 32'(burst), 32'(beat), 32'hc0ffee00 ^ 32'(index * 977 + beat)};
  endfunction

  // memory: output beats and their owner
  logic [127:0] memory[longint unsigned];
  int unsigned owner[longint unsigned];

  function automatic void make_script();
    longint unsigned cursor;
    int unsigned seq[NumCells];
    cursor = OutBase;
    seq = '{0, 0};
    for (int i = 0; i < event_count; i++) begin
      int unsigned pick;
      cell_t cell_id;
      pick = $urandom_range(0, 99);
      cell_id = cell_t'($urandom_range(0, 1));
      ev_kind[i] = pick < 55 ? EvItem : pick < 85 ? EvSkip : pick < 95 ? EvSummary : EvDescError;
      ev_note[i] = '0;
      ev_note[i].cell_id = cell_id;
      ev_note[i].tag = tag_t'($urandom());
      ev_note[i].desc_index = RingIdxW'($urandom());
      case (ev_kind[i])
        EvItem, EvSkip: begin
          ev_note[i].kind = NoteSkip;
          ev_note[i].alloc = AllocW'($urandom());
          ev_note[i].slot = 1'($urandom());
          ev_note[i].status = $urandom_range(0, 1) ? 8'h01 : 8'h08;
        end
        EvSummary: begin
          ev_note[i].kind = NoteSummary;
          ev_note[i].status = 8'($urandom_range(0, 3) << 3);
          ev_note[i].completed = 8'($urandom());
          ev_note[i].expired = 8'($urandom());
          ev_note[i].invalid = 8'($urandom());
          ev_note[i].aborted = 8'($urandom());
        end
        default: begin
          ev_note[i].kind = NoteDescError;
          ev_note[i].status = 8'h01;
        end
      endcase
      ev_est[i].noise = $urandom();
      for (int l = 0; l < MaxLayers; l++) begin
        ev_est[i].power[l] = $urandom();
        ev_est[i].offset[l] = 16'($urandom());
        ev_gain[i][l] = 16'($urandom());
      end
      ev_rd_error[i] = $urandom_range(0, 9) == 0;
      ev_bursts[i] = ev_kind[i] == EvItem ? $urandom_range(1, MaxBursts) : 0;
      ev_pieces[i] = 0;
      for (int b = 0; b < ev_bursts[i]; b++) begin
        int unsigned beats;
        beats = 3 * $urandom_range(1, 4);
        if ($urandom_range(0, 3) == 0) begin
          longint unsigned page_edge;
          page_edge = ((cursor + 4095) / 4096) * 4096 - 16 * $urandom_range(1, beats);
          cursor = page_edge >= cursor ? page_edge : page_edge + 4096;
        end
        ev_burst_addr[i][b] = cursor;
        ev_burst_beats[i][b] = beats;
        for (int k = 0; k < beats; k++) owner[cursor + 16 * k] = i;
        ev_pieces[i] += ((cursor % 4096) + 16 * beats > 4096) ? 2 : 1;
        cursor += 16 * beats + 16 * $urandom_range(0, 3);
      end
      ev_seq[i] = seq[cell_id];
      seq[cell_id]++;
      cell_events[cell_id].push_back(i);
      ev_wr_error[i] = 1'b0;
      ev_abortable[i] = 1'b0;
      ev_answered[i] = 0;
    end
  endfunction

  // entry driver, in script order; items fire, notes are taken
  int unsigned next_event;
  int unsigned gap;
  int unsigned pipe_out[$];
  int unsigned pipe_est[$];
  int unsigned pipe_gain[$];
  int unsigned pipe_stat[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      item.valid <= 1'b0;
      note.valid <= 1'b0;
      gap <= 0;
    end else if (item.fire) begin
      pipe_out.push_back(next_event);
      pipe_est.push_back(next_event);
      pipe_gain.push_back(next_event);
      pipe_stat.push_back(next_event);
      item.valid <= 1'b0;
      next_event <= next_event + 1;
      gap <= $urandom_range(0, 3) == 0 ? $urandom_range(0, 300) : $urandom_range(0, 10);
    end else if (note.valid && note.ready) begin
      note.valid <= 1'b0;
      next_event <= next_event + 1;
      gap <= $urandom_range(0, 4) == 0 ? $urandom_range(0, 40) : 0;
    end else if (gap != 0) begin
      gap <= gap - 1;
    end else if (!item.valid && !note.valid && next_event < event_count
                 && !ctl.abort[ev_note[next_event].cell_id]) begin
      if (ev_kind[next_event] == EvItem) begin
        item_t it;
        it = '0;
        it.cell_id = ev_note[next_event].cell_id;
        it.tag = ev_note[next_event].tag;
        it.alloc = ev_note[next_event].alloc;
        it.slot = ev_note[next_event].slot;
        item.valid <= 1'b1;
        item.item <= it;
      end else begin
        note.valid <= 1'b1;
        note.note <= ev_note[next_event];
      end
    end
  end

  // the pipeline drops every item of an aborting cell
  function automatic void drop_aborted(ref int unsigned queue[$]);
    int unsigned kept[$];
    foreach (queue[i]) if (!ctl.abort[ev_note[queue[i]].cell_id]) kept.push_back(queue[i]);
    queue = kept;
  endfunction

  // pipeline outputs, each stream in item order
  int unsigned out_burst;
  int unsigned out_beat_idx;
  int unsigned est_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= 1'b0;
      out_burst <= 0;
      out_beat_idx <= 0;
    end else begin
      int unsigned index;
      int unsigned b;
      int unsigned k;
      b = out_burst;
      k = out_beat_idx;
      if (out.valid && out.ready) begin
        index = pipe_out[0];
        if (k + 1 == ev_burst_beats[index][b]) begin
          k = 0;
          b++;
          if (b == ev_bursts[index]) begin
            void'(pipe_out.pop_front());
            b = 0;
          end
        end else begin
          k++;
        end
      end
      if (pipe_out.size() != 0 && ctl.abort[ev_note[pipe_out[0]].cell_id]) begin
        b = 0;
        k = 0;
      end
      drop_aborted(pipe_out);
      out_burst <= b;
      out_beat_idx <= k;
      if (pipe_out.size() != 0 && (k != 0 || $urandom_range(0, 2) != 0)) begin
        index = pipe_out[0];
        out.valid <= 1'b1;
        out.data <= out_beat(index, b, k);
        out.addr <= addr_t'(ev_burst_addr[index][b]);
        out.first <= k == 0;
        out.last <= k + 1 == ev_burst_beats[index][b];
        out.item_last <= k + 1 == ev_burst_beats[index][b] && b + 1 == ev_bursts[index];
        out.cell_id <= ev_note[index].cell_id;
      end else begin
        out.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      est.valid <= 1'b0;
      gain.valid <= 1'b0;
      rdstat.valid <= 1'b0;
    end else begin
      if (est.valid && est.ready) void'(pipe_est.pop_front());
      if (gain.valid && gain.ready) void'(pipe_gain.pop_front());
      if (rdstat.valid && rdstat.ready) void'(pipe_stat.pop_front());
      drop_aborted(pipe_est);
      drop_aborted(pipe_gain);
      drop_aborted(pipe_stat);
      est.valid <= pipe_est.size() != 0 && $urandom_range(0, 3) == 0;
      if (pipe_est.size() != 0) begin
        est.est <= ev_est[pipe_est[0]];
        est.cell_id <= ev_note[pipe_est[0]].cell_id;
      end
      gain.valid <= pipe_gain.size() != 0 && $urandom_range(0, 5) == 0;
      if (pipe_gain.size() != 0) begin
        gain.gain <= ev_gain[pipe_gain[0]];
        gain.cell_id <= ev_note[pipe_gain[0]].cell_id;
      end
      rdstat.valid <= pipe_stat.size() != 0 && $urandom_range(0, 7) == 0;
      if (pipe_stat.size() != 0) begin
        rdstat.error <= ev_rd_error[pipe_stat[0]];
        rdstat.cell_id <= ev_note[pipe_stat[0]].cell_id;
      end
    end
  end

  // memory: address, data and responses
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    int unsigned id;
    bit error;
    bit record;
  } aw_t;
  typedef struct {
    longint unsigned ready_at;
    bit error;
  } b_t;
  aw_t aw_queue[$];
  logic wready_draw;
  int unsigned aw_open;
  logic aw_any;

  // data is taken only behind an accepted address
  assign wready = wready_draw && aw_any;
  b_t b_queue[NumCells][$];
  int unsigned w_beat;
  int unsigned aw_count;
  int unsigned w_bursts;
  logic [127:0] w_record[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready_draw <= 1'b0;
      bvalid <= 1'b0;
      aw_open = 0;
      aw_any <= 1'b0;
      w_beat = 0;
    end else begin
      if (wvalid && w_beat == 0 && aw_count + 32'(awvalid) <= w_bursts) fail("write data ahead of its address");
      if (awvalid && awready) begin
        aw_t a;
        checks++;
        a.addr = awaddr;
        a.beats = awlen + 1;
        a.id = awid;
        a.record = awaddr >= 40'(RingBase0);
        a.error = $urandom_range(0, 99) < (a.record ? rec_error_pct : out_error_pct);
        if ((a.addr % 4096) + 16 * a.beats > 4096) fail($sformatf("write at %h of %0d beats crosses 4 KB", a.addr, a.beats));
        if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awlock || awprot != '0 || awqos != '0)
          fail("write attributes");
        if (a.record) begin
          if (a.beats != 4 || a.addr % 64 != 0) fail("record write shape");
          if ((a.addr >= RingBase1) != (a.id == 1)) fail("record written with the other cell_id's ID");
        end else begin
          int unsigned index;
          if (!owner.exists(a.addr)) begin
            fail($sformatf("output write at %h not expected", a.addr));
          end else begin
            index = owner[a.addr];
            if (ev_note[index].cell_id != cell_t'(a.id)) fail("output written with the other cell_id's ID");
            if (a.error) ev_wr_error[index] = 1'b1;
          end
        end
        aw_queue.push_back(a);
        aw_count++;
        aw_open++;
      end
      if (wvalid && wready) begin
        aw_t a;
        checks++;
        if (w_beat == 0) w_bursts++;
        if (aw_queue.size() == 0) begin
          fail("write data without an accepted address");
        end else begin
          a = aw_queue[0];
          if (wstrb != '1) fail("write strobes");
          if (wlast != (w_beat + 1 == a.beats)) fail("wlast");
          if (!a.error) memory[a.addr + 16 * w_beat] = wdata;
          if (a.record) w_record[w_beat] = wdata;
          if (a.record && w_beat == 0) check_record_order(wdata, a.id);
          if (w_beat + 1 == a.beats) begin
            void'(aw_queue.pop_front());
            aw_open--;
            b_queue[a.id].push_back('{ready_at: cycle + $urandom_range(2, 150), error: a.error});
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (bvalid && bready) begin
        void'(b_queue[bid].pop_front());
      end
      awready <= $urandom_range(0, 9) < 7;
      wready_draw <= $urandom_range(0, 9) < 8;
      // aw_open changes at the edge, so wready follows it through a flop; seen through an
      // assign it raced the design's sampling of wready and a beat was counted on one side only
      aw_any <= aw_open != 0;
      if (!(bvalid && !bready)) begin
        int pick;
        pick = -1;
        if ($urandom_range(0, 9) < 8) begin
          bit ready0;
          bit ready1;
          ready0 = b_queue[0].size() != 0 && b_queue[0][0].ready_at <= cycle;
          ready1 = b_queue[1].size() != 0 && b_queue[1][0].ready_at <= cycle;
          if (ready0 && ready1) pick = $urandom_range(0, 1);
          else if (ready0) pick = 0;
          else if (ready1) pick = 1;
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid <= pick[0];
          bresp <= b_queue[pick][0].error ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  // output writes answered per item
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      // responses of a cell_id come in address order; the oldest unanswered piece of the cell_id is answered
      answer_piece(bid);
    end
  end

  int unsigned piece_owner[NumCells][$];

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      if (awaddr >= 40'(RingBase0)) piece_owner[awid].push_back(-1);
      else if (owner.exists(longint'(awaddr))) piece_owner[awid].push_back(owner[longint'(awaddr)]);
    end
  end

  function automatic void answer_piece(logic [0:0] id);
    int index;
    if (piece_owner[id].size() == 0) return;
    index = piece_owner[id].pop_front();
    if (index >= 0) ev_answered[index]++;
  endfunction

  // a record goes out only after every output write of its item was answered
  function automatic void check_record_order(logic [127:0] word, logic [0:0] id);
    int unsigned seq;
    seq = word[15:0];
    if (seq >= cell_events[id].size()) begin
      fail($sformatf("record of cell_id %0d with sequence %0d not expected", id, seq));
      return;
    end
    begin
      int unsigned index;
      index = cell_events[id][seq];
      if (ev_kind[index] == EvItem && word[63:56] != 8'h10 && ev_answered[index] != ev_pieces[index])
        fail($sformatf("record %0d of cell_id %0d written before its outputs were answered", seq, id));
    end
  endfunction

  // software reading the ring
  int unsigned last_seq[NumCells];
  bit seen_any[NumCells];
  int unsigned records_seen[NumCells];
  int unsigned drops[NumCells];
  int unsigned report_errors[NumCells];
  int unsigned items_done[NumCells];
  int unsigned summaries_written[NumCells];
  int unsigned summaries_seen[NumCells];
  logic [RingIdxW-1:0] wr_seen[NumCells];
  int unsigned rd_lag[NumCells];

  function automatic logic [127:0] expected_word(int unsigned index, int unsigned w, bit aborted);
    logic [127:0] word;
    note_t n;
    n = ev_note[index];
    word = '0;
    if (w == 0) begin
      word[15:0] = 16'(ev_seq[index]);
      word[47:32] = n.tag;
      case (ev_kind[index])
        EvItem: begin
          word[23:16] = 8'd1;
          word[51:48] = n.alloc;
          word[52] = n.slot;
          if (aborted) begin
            word[63:56] = 8'h10;
          end else begin
            word[57] = ev_rd_error[index];
            word[58] = ev_wr_error[index];
            word[95:64] = ev_est[index].noise;
          end
        end
        EvSkip: begin
          word[23:16] = 8'd1;
          word[51:48] = n.alloc;
          word[52] = n.slot;
          word[63:56] = n.status;
        end
        EvSummary: begin
          word[23:16] = 8'd2;
          word[63:56] = n.status;
          word[71:64] = n.completed;
          word[79:72] = n.expired;
          word[87:80] = n.invalid;
          word[95:88] = n.aborted;
          word[111:96] = n.desc_index;
        end
        default: begin
          word[23:16] = 8'd3;
          word[63:56] = 8'd1;
          word[111:96] = n.desc_index;
        end
      endcase
    end else if ((w == 1 || w == 2) && ev_kind[index] == EvItem && !aborted) begin
      for (int h = 0; h < 2; h++) begin
        int l;
        l = 2 * (w - 1) + h;
        word[64*h+:32] = ev_est[index].power[l];
        word[64*h+32+:16] = ev_est[index].offset[l];
        word[64*h+48+:16] = ev_gain[index][l];
      end
    end
    return word;
  endfunction

  function automatic void read_record(int unsigned c, logic [RingIdxW-1:0] index);
    longint unsigned base;
    logic [127:0] words[4];
    int unsigned seq;
    int unsigned ev;
    bit match_normal;
    bit match_abort;
    base = (c == 0 ? RingBase0 : RingBase1) + 64 * (index % (1 << (ring_log2 + c)));
    for (int w = 0; w < 4; w++) words[w] = memory.exists(base + 16 * w) ? memory[base + 16 * w] : 'x;
    checks++;
    seq = words[0][15:0];
    if (seen_any[c] && seq <= last_seq[c]) fail($sformatf("cell_id %0d ring slot %0d holds sequence %0d after %0d", c, index, seq, last_seq[c]));
    if (seq >= cell_events[c].size()) begin
      fail($sformatf("cell_id %0d sequence %0d beyond the script", c, seq));
      return;
    end
    if (words[0][24] && drops[c] == 0) fail($sformatf("cell_id %0d overflow flag without a drop", c));
    ev = cell_events[c][seq];
    match_normal = 1'b1;
    match_abort = ev_abortable[ev] && ev_kind[ev] == EvItem;
    for (int w = 0; w < 4; w++) begin
      logic [127:0] got;
      got = words[w];
      if (w == 0) got[24] = 1'b0;
      if (got !== expected_word(ev, w, 1'b0)) match_normal = 1'b0;
      if (got !== expected_word(ev, w, 1'b1)) match_abort = 1'b0;
    end
    if (!match_normal && !match_abort) begin
      fail($sformatf("cell_id %0d record %0d: %h %h %h, expected %h %h %h", c, seq, words[0], words[1], words[2],
                     expected_word(ev, 0, 1'b0), expected_word(ev, 1, 1'b0), expected_word(ev, 2, 1'b0)));
    end
    if (ev_kind[ev] == EvSummary) summaries_seen[c]++;
    seen_any[c] = 1'b1;
    last_seq[c] = seq;
    records_seen[c]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.rring_rd <= '0;
      for (int c = 0; c < NumCells; c++) begin
        wr_seen[c] = '0;
        rd_lag[c] = 0;
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        while (wr_seen[c] != ctl.rring_wr[c]) begin
          read_record(c, wr_seen[c]);
          wr_seen[c]++;
        end
        if (evt.dropped[c]) drops[c]++;
        if (evt.report_error[c]) report_errors[c]++;
        if (evt.item_done[c]) items_done[c]++;
        if (evt.summary_written[c]) summaries_written[c]++;
        if (rd_lag[c] != 0) begin
          rd_lag[c]--;
        end else if (ctl.rring_rd[c] != ctl.rring_wr[c]) begin
          ctl.rring_rd[c] <= ctl.rring_rd[c] + 1;
          rd_lag[c] = $urandom_range(0, 9) == 0 ? $urandom_range(100, 3000) : $urandom_range(0, 20);
        end
      end
    end
  end

  // abort of cell_id 1 now and then
  longint unsigned abort_since;
  int unsigned aborts_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl.abort <= '0;
    end else if (ctl.abort[1]) begin
      if (!ctl.wr_busy[1] && cycle > abort_since + 20) ctl.abort[1] <= 1'b0;
      if (cycle > abort_since + 50000) begin
        fail("abort of cell_id 1 does not complete");
        ctl.abort[1] <= 1'b0;
      end
    end else if (aborts_done < aborts_wanted && next_event > 20 && $urandom_range(0, 4000) == 0) begin
      ctl.abort[1] <= 1'b1;
      abort_since <= cycle;
      aborts_done <= aborts_done + 1;
      for (int i = 0; i < next_event + 1 && i < event_count; i++) begin
        if (ev_note[i].cell_id == 1'b1) ev_abortable[i] = 1'b1;
      end
    end
  end

  // outputs in the first cycle after reset
  bit in_reset;

  always @(posedge clk) begin
    if (rst_n && in_reset) begin
      checks++;
      if (awvalid || wvalid || bready) fail("valid or ready output high in the first cycle after reset");
    end
    in_reset <= !rst_n;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int fd;
    int n;
    fd = $fopen("items.txt", "r");
    n = $fscanf(fd, "%d %d %d %d %d", event_count, ring_log2, out_error_pct, rec_error_pct, aborts_wanted);
    $fclose(fd);
    make_script();
    ctl.rring_base[0] = addr_t'(RingBase0);
    ctl.rring_base[1] = addr_t'(RingBase1);
    ctl.rring_log2[0] = RingLog2W'(ring_log2);
    ctl.rring_log2[1] = RingLog2W'(ring_log2 + 1);
    cycle = 0;
    next_event = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while ((next_event < event_count || pipe_out.size() != 0 || ctl.wr_busy != '0 || ctl.abort != '0
            || ctl.rring_rd != ctl.rring_wr) && cycle < TimeoutCycles) @(posedge clk);
    if (cycle >= TimeoutCycles) fail("cycle watchdog: records not finished");
    repeat (50) @(posedge clk);

    // accounting: every sequence number is seen, dropped or lost
    for (int c = 0; c < NumCells; c++) begin
      checks++;
      if (records_seen[c] + drops[c] + report_errors[c] != cell_events[c].size())
        fail($sformatf("cell_id %0d: %0d records seen, %0d dropped, %0d lost, %0d produced", c, records_seen[c],
                       drops[c], report_errors[c], cell_events[c].size()));
      $display("cell_id %0d: %0d records, %0d seen, %0d dropped, %0d lost, %0d summaries written", c,
               cell_events[c].size(), records_seen[c], drops[c], report_errors[c], summaries_written[c]);
    end
    checks++;
    if (summaries_written[0] != summaries_seen[0])
      fail($sformatf("cell 0: %0d summary events, %0d summaries seen", summaries_written[0], summaries_seen[0]));

    // output data of items not caught by an abort
    for (int i = 0; i < event_count; i++) begin
      if (ev_kind[i] != EvItem || ev_abortable[i]) continue;
      for (int b = 0; b < ev_bursts[i]; b++) begin
        for (int k = 0; k < ev_burst_beats[i][b]; k++) begin
          longint unsigned a;
          a = ev_burst_addr[i][b] + 16 * k;
          checks++;
          if (memory.exists(a) ? memory[a] != out_beat(i, b, k) : !ev_wr_error[i])
            fail($sformatf("output beat at %h of item %0d", a, i));
        end
      end
    end
    $display("events %0d, aborts %0d, cycles %0d", event_count, aborts_done, cycle);
    $display("%0d passed, %0d failed", checks, errors);
    if (errors != 0) $fatal(1, "writer bench failed");
    $finish;
  end

endmodule
