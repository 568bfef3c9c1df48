module ykp_ul_wr_seq
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic note_valid,
    input cell_t note_cell,
    input note_kind_e note_kind,
    input logic [NumCells-1:0] read_step,
    input logic awready,
    input logic wready_draw,
    input logic bvalid,
    input logic [0:0] bid,
    input logic [1:0] bresp
);

  localparam int unsigned QueueRecords = 2;
  localparam int unsigned RecordWrites = 2;
  localparam int unsigned RingLog2 = 2;
  localparam int unsigned RingSlots = 1 << RingLog2;
  localparam int unsigned OpenW = 4;
  localparam int unsigned Pending = 4;
  localparam int unsigned PendingW = $clog2(Pending);

  ykp_ul_item_if item ();
  ykp_ul_note_if note ();
  ykp_ul_out_if out ();
  ykp_ul_est_if est ();
  ykp_ul_gain_if gain ();
  ykp_ul_rdstat_if rdstat ();
  ykp_ul_ctl_if ctl ();
  ykp_ul_evt_if evt ();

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
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic bready;

  ykp_ul_wr #(
      .OutBeats    (16),
      .EntryDepth  (2),
      .ItemLimit   (2),
      .QueueRecords(QueueRecords),
      .RecordWrites(RecordWrites),
      .RespDepth   (4)
  ) u_wr (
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

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // records from notes only; the tag carries the cell
  always_comb begin
    item.valid = 1'b0;
    item.item = '0;
    item.rd_ready = 1'b1;
    item.ref_ready = 1'b1;
    item.chest_ready = 1'b1;
    item.mmse_ready = 1'b1;
    item.eq_ready = 1'b1;
    out.valid = 1'b0;
    out.data = '0;
    out.addr = '0;
    out.first = 1'b0;
    out.last = 1'b0;
    out.item_last = 1'b0;
    out.cell_id = '0;
    est.valid = 1'b0;
    est.est = '0;
    est.cell_id = '0;
    gain.valid = 1'b0;
    gain.gain = '0;
    gain.cell_id = '0;
    rdstat.valid = 1'b0;
    rdstat.error = 1'b0;
    rdstat.cell_id = '0;
    note.valid = note_valid;
    note.note = '0;
    note.note.kind = note_kind;
    note.note.cell_id = note_cell;
    note.note.tag = tag_t'(note_cell);
    // an abort changes only the status of item records, so it is left out here
    ctl.abort = '0;
  end

  always_comb begin
    assume (note_kind != note_kind_e'(2'd3));
  end

  // The cover task drives skip notes of cell 0 alone into a memory that takes every address and beat
  // at once and answers each write as soon as its data is in, with software reading every record at
  // once. A witness of that narrower harness is one of the full harness too, and without it the
  // solver did not reach a record seen after a loss within 24 steps.
`ifdef FAST_MEMORY
  always_comb begin
    assume (note_cell == cell_t'(0) && note_kind == NoteSkip);
    assume (awready && wready_draw && read_step[0]);
    if (answerable(1'b0)) assume (bvalid && bid == 1'b0);
  end
`endif

  // a ring of four records per cell, read by software at any pace
  logic [NumCells-1:0][RingIdxW-1:0] rd_index_q;
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.rring_base[c] = addr_t'(c + 1) << 12;
      ctl.rring_log2[c] = RingLog2W'(RingLog2);
      ctl.rring_rd[c]   = rd_index_q[c];
    end
  end

  // memory: data taken only behind an accepted address, one response per write, held until taken
  logic aw_take;
  logic w_take;
  logic b_take;
  logic [NumCells-1:0][OpenW-1:0] issued_q;
  logic [OpenW-1:0] w_open_q;
  logic bvalid_past_q;
  logic [0:0] bid_past_q;
  logic [1:0] bresp_past_q;

  assign wready  = wready_draw && w_open_q != '0;
  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign b_take  = bvalid && bready;

  always_ff @(posedge clk) begin
    bvalid_past_q <= rst_n && bvalid && !bready;
    bid_past_q <= bid;
    bresp_past_q <= bresp;
  end

  always_comb begin
    if (bvalid) assume (answerable(bid));
    if (bvalid_past_q) assume (bvalid && bid == bid_past_q && bresp == bresp_past_q);
  end

  // writes of each cell in address order: ring slot and sequence number, answered in order
  logic [NumCells-1:0][Pending-1:0][RingLog2-1:0] pend_slot_q;
  logic [NumCells-1:0][Pending-1:0][SeqW-1:0] pend_seq_q;
  logic [NumCells-1:0][PendingW-1:0] pend_wr_q;
  logic [NumCells-1:0][PendingW-1:0] pend_rd_q;
  logic [NumCells-1:0][PendingW:0] pend_count_q;
  logic [NumCells-1:0][PendingW:0] written_count_q;
  logic [Pending-1:0][0:0] aw_cell_q;
  logic [Pending-1:0][RingLog2-1:0] aw_slot_q;
  logic [PendingW-1:0] aw_wr_q;
  logic [PendingW-1:0] aw_rd_q;
  logic [1:0] beat_q;

  function automatic logic answerable(logic [0:0] id);
    return written_count_q[id] != '0;
  endfunction

  // software's view: the sequence number in every ring slot
  logic [NumCells-1:0][RingSlots-1:0][SeqW-1:0] slot_seq_q;
  logic [NumCells-1:0][RingSlots-1:0] slot_full_q;
  logic [NumCells-1:0][SeqW-1:0] produced_q;
  logic [NumCells-1:0][SeqW-1:0] seen_q;
  logic [NumCells-1:0][SeqW-1:0] gaps_q;
  logic [NumCells-1:0][SeqW-1:0] last_seq_q;
  logic [NumCells-1:0] any_seen_q;
  logic [NumCells-1:0][SeqW-1:0] dropped_q;
  logic [NumCells-1:0][SeqW-1:0] lost_q;
  logic [NumCells-1:0][RingIdxW-1:0] wr_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      w_open_q <= '0;
      pend_wr_q <= '0;
      pend_rd_q <= '0;
      pend_count_q <= '0;
      written_count_q <= '0;
      aw_wr_q <= '0;
      aw_rd_q <= '0;
      beat_q <= '0;
      slot_full_q <= '0;
      produced_q <= '0;
      seen_q <= '0;
      gaps_q <= '0;
      any_seen_q <= '0;
      dropped_q <= '0;
      lost_q <= '0;
      wr_index_q <= '0;
      rd_index_q <= '0;
    end else begin
      w_open_q <= w_open_q + OpenW'(aw_take) - OpenW'(w_take && wlast);
      if (aw_take) begin
        aw_cell_q[aw_wr_q] <= awid;
        aw_slot_q[aw_wr_q] <= awaddr[6+:RingLog2];
        aw_wr_q <= aw_wr_q + PendingW'(1);
      end
      if (w_take) beat_q <= beat_q + 2'd1;
      if (w_take && beat_q == 2'd0) begin
        pend_slot_q[aw_cell_q[aw_rd_q]][pend_wr_q[aw_cell_q[aw_rd_q]]] <= aw_slot_q[aw_rd_q];
        pend_seq_q[aw_cell_q[aw_rd_q]][pend_wr_q[aw_cell_q[aw_rd_q]]]  <= wdata[SeqW-1:0];
      end
      for (int c = 0; c < NumCells; c++) begin
        logic push;
        logic pop;
        push = w_take && wlast && aw_cell_q[aw_rd_q] == 1'(c);
        pop  = b_take && bid == 1'(c);
        issued_q[c] <= issued_q[c] + OpenW'(aw_take && awid == 1'(c)) - OpenW'(pop);
        if (push) pend_wr_q[c] <= pend_wr_q[c] + PendingW'(1);
        if (pop) pend_rd_q[c] <= pend_rd_q[c] + PendingW'(1);
        written_count_q[c] <= written_count_q[c] + (PendingW + 1)'(push) - (PendingW + 1)'(pop);
        if (pop && !bresp[1]) begin
          slot_seq_q[c][pend_slot_q[c][pend_rd_q[c]]]  <= pend_seq_q[c][pend_rd_q[c]];
          slot_full_q[c][pend_slot_q[c][pend_rd_q[c]]] <= 1'b1;
        end
        produced_q[c] <= produced_q[c] + SeqW'(note.valid && note.ready && note_cell == cell_t'(c));
        dropped_q[c] <= dropped_q[c] + SeqW'(evt.dropped[c]);
        lost_q[c] <= lost_q[c] + SeqW'(evt.report_error[c]);
        if (read_step[c] && rd_index_q[c] != ctl.rring_wr[c]) rd_index_q[c] <= rd_index_q[c] + 1'b1;
        if (ctl.rring_wr[c] != wr_index_q[c]) begin
          wr_index_q[c] <= ctl.rring_wr[c];
          seen_q[c] <= seen_q[c] + SeqW'(1);
          last_seq_q[c] <= slot_seq_q[c][wr_index_q[c][RingLog2-1:0]];
          any_seen_q[c] <= 1'b1;
        end
      end
      if (w_take && wlast) aw_rd_q <= aw_rd_q + PendingW'(1);
    end
  end

  // properties
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [SeqW-1:0] new_seq;
    assign new_seq = slot_seq_q[c][wr_index_q[c][RingLog2-1:0]];

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        if (ctl.rring_wr[c] != wr_index_q[c]) begin
          // the write index moves by one onto a slot written OKAY with a newer record of this cell
          ap_step : assert (ctl.rring_wr[c] == wr_index_q[c] + 1'b1);
          ap_slot_written : assert (slot_full_q[c][wr_index_q[c][RingLog2-1:0]]);
          ap_increasing :
          assert (!any_seen_q[c] || new_seq - last_seq_q[c] - 1'b1 < SeqW'(16'h8000));
          ap_produced : assert (new_seq - produced_q[c] >= SeqW'(16'h8000));
          // with nothing dropped or lost, sequence numbers are seen contiguously from 0
          if (dropped_q[c] == '0 && lost_q[c] == '0) begin
            ap_contiguous : assert (new_seq == seen_q[c]);
          end
        end
        if (!ctl.wr_busy[c]) begin
          // when the cell is idle every sequence number was seen once, dropped or lost
          ap_conserved : assert (produced_q[c] == seen_q[c] + dropped_q[c] + lost_q[c]);
        end
        ap_accounted :
        assert (seen_q[c] + dropped_q[c] + lost_q[c] - produced_q[c] >= SeqW'(16'h8000)
                               || seen_q[c] + dropped_q[c] + lost_q[c] == produced_q[c]);
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_error_response : cover (b_take && bresp[1]);
      cp_rewrite :
      cover (u_wr.g_cell[0].u_cell.rewind_fire && u_wr.g_cell[0].u_cell.head_q !=
                          u_wr.g_cell[0].u_cell.front_q);
      cp_drop : cover (evt.dropped[0]);
    end
  end

  // A record seen after a loss lies beyond the depth at which the cover solver finishes, so the
  // witness task asserts that it never happens and expects the bounded search to find a trace.
`ifdef WITNESS
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      ap_no_record_after_loss : assert (!(lost_q[0] != '0 && ctl.rring_wr[0] != wr_index_q[0]));
    end
  end
`endif

  logic unused;
  assign unused = ^{awlen, awsize, awburst, awlock, awcache, awprot, awqos, wstrb, issued_q, evt.item_done,
                    evt.summary_written, evt.desc_error, evt.alloc_error, evt.read_error, evt.write_error,
                    evt.expired, ctl.wr_busy, gaps_q};

endmodule
