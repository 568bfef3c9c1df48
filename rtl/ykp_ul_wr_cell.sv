module ykp_ul_wr_cell
  import ykp_ul_pkg::*;
#(
    parameter int unsigned EntryDepth = 16,
    parameter int unsigned ItemLimit = 4,
    parameter int unsigned QueueRecords = 8,
    parameter int unsigned RecordWrites = 8,
    parameter int unsigned RespDepth = 16,
    localparam int unsigned RamAddrW = $clog2(QueueRecords + RecordWrites) + 2
) (
    input logic clk,
    input logic rst_n,

    input logic cell_abort,

    // entries in the cell's order
    input logic item_push,
    input tag_t item_tag,
    input logic [AllocW-1:0] item_alloc,
    input logic item_slot,
    output logic item_room,
    input logic note_push,
    input note_t note,
    output logic note_room,

    // figures of the cell's items, in item order
    input logic est_push,
    input est_t est,
    output logic est_room,
    input logic gain_push,
    input logic [MaxLayers-1:0][GainW-1:0] gain,
    output logic gain_room,
    input logic stat_push,
    input logic stat_error,
    output logic stat_room,

    // output writes of the cell as their addresses are issued
    input  logic out_issue,
    input  logic out_item_last,
    output logic aw_room,

    // next record write
    output logic rec_valid,
    output addr_t rec_addr,
    output logic [RamAddrW-1:0] rec_start,
    output logic rec_overflow,
    input logic rec_issue,

    input logic b_valid,
    input logic b_error,

    input logic ram_rd_en,
    input logic [RamAddrW-1:0] ram_rd_addr,
    output beat_t ram_rd_data,

    input addr_t rring_base,
    input logic [RingLog2W-1:0] rring_log2,
    input logic [RingIdxW-1:0] rring_rd,
    output logic [RingIdxW-1:0] rring_wr,

    output logic evt_item_done,
    output logic evt_summary_written,
    output logic evt_desc_error,
    output logic evt_alloc_error,
    output logic evt_read_error,
    output logic evt_write_error,
    output logic evt_expired,
    output logic evt_dropped,
    output logic evt_report_error,

    output logic busy
);

  localparam int unsigned Slots = QueueRecords + RecordWrites;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned QueueCountW = $clog2(QueueRecords + 1);
  localparam int unsigned RealCountW = $clog2(ItemLimit + 1);
  localparam int unsigned RespCountW = $clog2(RespDepth + 1);
  localparam int unsigned FigureDepth = ItemLimit;
  localparam int unsigned RecordShift = 6;
  localparam int unsigned GainBeatW = MaxLayers * GainW;

  typedef struct packed {
    logic  real_item;
    note_t note;
  } entry_t;

  typedef struct packed {
    logic record;
    logic item_last;
    logic [SlotW-1:0] slot;
  } resp_t;

  // entries
  entry_t entry_in;
  entry_t entry;
  logic entry_empty;
  logic entry_full;
  logic entry_pop;
  logic [RealCountW-1:0] real_count_q;

  always_comb begin
    entry_in = '0;
    if (item_push) begin
      entry_in.real_item  = 1'b1;
      entry_in.note.tag   = item_tag;
      entry_in.note.alloc = item_alloc;
      entry_in.note.slot  = item_slot;
    end else begin
      entry_in.note = note;
    end
  end

  ykp_fe_fifo #(
      .Width($bits(entry_t)),
      .Depth(EntryDepth)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (item_push || note_push),
      .push_data(entry_in),
      .pop      (entry_pop),
      .pop_data (entry),
      .empty    (entry_empty),
      .full     (entry_full)
  );

  assign item_room = !entry_full && real_count_q != RealCountW'(ItemLimit);
  assign note_room = !entry_full;

  // figures, dropped while the cell aborts
  est_t est_head;
  logic [GainBeatW-1:0] gain_head;
  logic stat_head;
  logic done_head;
  logic est_empty;
  logic gain_empty;
  logic stat_empty;
  logic done_empty;
  logic est_full;
  logic gain_full;
  logic stat_full;
  logic done_full;
  logic figures_pop;
  logic done_push;
  logic done_error;

  ykp_fe_fifo #(
      .Width($bits(est_t)),
      .Depth(FigureDepth)
  ) u_est (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cell_abort),
      .push     (est_push),
      .push_data(est),
      .pop      (figures_pop),
      .pop_data (est_head),
      .empty    (est_empty),
      .full     (est_full)
  );

  ykp_fe_fifo #(
      .Width(GainBeatW),
      .Depth(FigureDepth)
  ) u_gain (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cell_abort),
      .push     (gain_push),
      .push_data(gain),
      .pop      (figures_pop),
      .pop_data (gain_head),
      .empty    (gain_empty),
      .full     (gain_full)
  );

  ykp_fe_fifo #(
      .Width(1),
      .Depth(FigureDepth)
  ) u_stat (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cell_abort),
      .push     (stat_push),
      .push_data(stat_error),
      .pop      (figures_pop),
      .pop_data (stat_head),
      .empty    (stat_empty),
      .full     (stat_full)
  );

  ykp_fe_fifo #(
      .Width(1),
      .Depth(FigureDepth)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cell_abort),
      .push     (done_push),
      .push_data(done_error),
      .pop      (figures_pop),
      .pop_data (done_head),
      .empty    (done_empty),
      .full     (done_full)
  );

  assign est_room  = !est_full;
  assign gain_room = !gain_full;
  assign stat_room = !stat_full;

  // write responses in address order
  resp_t resp_in;
  resp_t resp;
  logic resp_empty;
  logic resp_full;
  logic [RespCountW-1:0] out_pending_q;
  logic out_error_q;

  assign aw_room = !resp_full;
  assign resp_in.record = rec_issue;
  assign resp_in.item_last = out_item_last;
  assign resp_in.slot = rec_start[RamAddrW-1:2];

  ykp_fe_fifo #(
      .Width($bits(resp_t)),
      .Depth(RespDepth)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (out_issue || rec_issue),
      .push_data(resp_in),
      .pop      (b_valid),
      .pop_data (resp),
      .empty    (resp_empty),
      .full     (resp_full)
  );

  logic b_out;
  logic b_record;

  assign b_out = b_valid && !resp.record;
  assign b_record = b_valid && resp.record;
  assign done_push = b_out && resp.item_last && !cell_abort;
  assign done_error = out_error_q || b_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_pending_q <= '0;
      out_error_q   <= 1'b0;
    end else begin
      out_pending_q <= out_pending_q + RespCountW'(out_issue) - RespCountW'(b_out);
      if (cell_abort || (b_out && resp.item_last)) out_error_q <= 1'b0;
      else if (b_out && b_error) out_error_q <= 1'b1;
    end
  end

  // record production
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] issue_q;
  logic [PtrW-1:0] front_q;
  logic [PtrW-1:0] tail_q;
  logic [QueueCountW-1:0] queue_count_q;
  logic [SeqW-1:0] seq_q;
  logic [Slots-1:0] lost_q;
  logic [Slots-1:0] done_q;
  logic [Slots-1:0] summary_q;
  logic [Slots-1:0] overflow_q;
  logic overflow_pending_q;

  logic latch_busy_q;
  logic [1:0] latch_beat_q;
  logic [2:0][AxiDataW-1:0] latch_q;
  logic latch_free;
  logic entry_ready;
  logic produce;
  logic produce_keep;
  logic produce_drop;
  logic normal_item;
  logic item_record;
  logic [StatusW-1:0] status;
  logic [2:0][AxiDataW-1:0] record;
  rec_type_e record_type;

  assign latch_free = !latch_busy_q || latch_beat_q == 2'd2;
  assign normal_item = entry.real_item && !cell_abort;
  assign entry_ready = !entry.real_item ||
      (cell_abort ? out_pending_q == '0 : !est_empty && !gain_empty && !stat_empty && !done_empty);
  assign produce = !entry_empty && latch_free && entry_ready;
  assign produce_keep = produce && queue_count_q != QueueCountW'(QueueRecords);
  assign produce_drop = produce && !produce_keep;
  assign entry_pop = produce;
  assign figures_pop = produce && normal_item;
  assign item_record = entry.real_item || entry.note.kind == NoteSkip;

  always_comb begin
    if (entry.real_item) begin
      status = '0;
      if (cell_abort) begin
        status[StatusAborted] = 1'b1;
      end else begin
        status[StatusReadError]  = stat_head;
        status[StatusWriteError] = done_head;
      end
    end else if (entry.note.kind == NoteDescError) begin
      status = StatusW'(1);
    end else begin
      status = entry.note.status;
    end
  end

  always_comb begin
    case (entry.note.kind)
      NoteSummary: record_type = RecSummary;
      NoteDescError: record_type = RecDescError;
      default: record_type = RecItem;
    endcase
    if (entry.real_item) record_type = RecItem;
  end

  always_comb begin
    record = '0;
    record[0][15:0] = seq_q;
    record[0][23:16] = record_type;
    record[0][47:32] = entry.note.tag;
    record[0][63:56] = status;
    if (item_record) begin
      record[0][51:48] = entry.note.alloc;
      record[0][52] = entry.note.slot;
    end
    if (normal_item) begin
      record[0][95:64] = est_head.noise;
      for (int l = 0; l < MaxLayers; l++) begin
        record[1+l/2][64*(l%2)+:32] = est_head.power[l];
        record[1+l/2][64*(l%2)+32+:16] = est_head.offset[l];
        record[1+l/2][64*(l%2)+48+:16] = gain_head[l*GainW+:GainW];
      end
    end else if (!item_record) begin
      record[0][111:96] = entry.note.desc_index;
      if (entry.note.kind == NoteSummary) begin
        record[0][71:64] = entry.note.completed;
        record[0][79:72] = entry.note.expired;
        record[0][87:80] = entry.note.invalid;
        record[0][95:88] = entry.note.aborted;
      end
    end
  end

  logic [RamAddrW-1:0] ram_wr_addr;
  beat_t ram_wr_data;

  assign ram_wr_addr = {tail_q[SlotW-1:0], latch_beat_q};

  always_comb begin
    case (latch_beat_q)
      2'd0: ram_wr_data = latch_q[0];
      2'd1: ram_wr_data = latch_q[1];
      default: ram_wr_data = latch_q[2];
    endcase
  end

  ykp_ram_2p #(
      .Depth(Slots * 4),
      .Width(AxiDataW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (latch_busy_q),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_busy_q <= 1'b0;
      latch_beat_q <= '0;
      latch_q <= '0;
      seq_q <= '0;
      real_count_q <= '0;
    end else begin
      if (produce_keep) begin
        latch_busy_q <= 1'b1;
        latch_beat_q <= '0;
        latch_q <= record;
      end else if (latch_busy_q) begin
        latch_busy_q <= latch_beat_q != 2'd2;
        latch_beat_q <= latch_beat_q + 2'd1;
      end
      if (produce) seq_q <= seq_q + SeqW'(1);
      real_count_q <= real_count_q + RealCountW'(item_push)
          - RealCountW'(produce && entry.real_item);
    end
  end

  // ring state
  logic [RingIdxW-1:0] rring_wr_q;
  logic [RingIdxW-1:0] rring_rd_q;
  logic [RingIdxW-1:0] wr_slot_q;
  logic [RingIdxW-1:0] ring_size;
  logic [RingLog2W-1:0] log2_clamped;
  logic [QueueCountW:0] rec_pending_q;
  logic rewind_q;
  logic rewind_fire;
  logic ring_full;
  logic issue_has;
  logic issue_lost;
  logic issue_first;
  logic issue_limit;
  logic step_skip;
  logic step_drop;
  logic retire;
  logic [SlotW-1:0] issue_slot;
  logic [SlotW-1:0] head_slot;
  logic [SlotW-1:0] tail_slot;
  logic [SlotW-1:0] produce_slot;
  logic [SlotW-1:0] b_slot;
  logic record_ok;
  logic record_error;

  // the ring registers are taken a cycle late, off the paths to the record address and the issue.
  // The full test compares RRING_RD with the write index minus the ring size. That difference is
  // formed a cycle ahead for each way the write index can move, and the way it moved picks one, so
  // no sum follows the issue and RRING_RD still reaches the test in the second cycle after its write.
  addr_t ring_base_q;
  logic [RingIdxW-1:0] ring_size_q;
  logic [RingIdxW-1:0] ring_mask_q;
  logic [RingIdxW-1:0] full_kept_q;
  logic [RingIdxW-1:0] full_issued_q;
  logic [RingIdxW-1:0] full_rewound_q;
  logic issued_q;
  logic rewound_q;

  assign log2_clamped = (rring_log2 > RingLog2W'(RingLog2Max)) ? RingLog2W'(RingLog2Max) : rring_log2;
  assign ring_size = RingIdxW'(1) << log2_clamped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_mask_q <= '0;
      full_kept_q <= '0;
      full_issued_q <= '0;
      full_rewound_q <= '0;
      issued_q <= 1'b0;
      rewound_q <= 1'b0;
    end else begin
      ring_base_q <= rring_base;
      ring_size_q <= ring_size;
      ring_mask_q <= ring_size - RingIdxW'(1);
      full_kept_q <= wr_slot_q - ring_size_q;
      full_issued_q <= wr_slot_q + RingIdxW'(1) - ring_size_q;
      full_rewound_q <= rring_wr_q - ring_size_q;
      issued_q <= rec_issue;
      rewound_q <= rewind_fire;
    end
  end

  always_comb begin
    if (rewound_q) ring_full = rring_rd_q == full_rewound_q;
    else if (issued_q) ring_full = rring_rd_q == full_issued_q;
    else ring_full = rring_rd_q == full_kept_q;
  end

  assign issue_slot = issue_q[SlotW-1:0];
  assign head_slot = head_q[SlotW-1:0];
  assign tail_slot = tail_q[SlotW-1:0];
  assign produce_slot = tail_slot + SlotW'(latch_busy_q && latch_beat_q == 2'd2);
  assign b_slot = resp.slot;
  assign issue_has = issue_q != tail_q && !rewind_q;
  assign issue_lost = lost_q[issue_slot];
  assign issue_first = issue_q == front_q;
  assign issue_limit = issue_q - head_q < PtrW'(RecordWrites);

  // a ring-full drop waits a cycle behind a queue-full drop, so each drop is one event
  assign step_skip = issue_has && issue_lost && issue_limit;
  assign step_drop = issue_has && !issue_lost && ring_full && issue_limit && !produce_drop;
  assign rec_valid = issue_has && !issue_lost && !ring_full && issue_limit;
  assign rec_addr = add_address(ring_base_q, addr_t'({wr_slot_q & ring_mask_q, RecordShift'(0)}));
  assign rec_start = {issue_slot, 2'b00};
  // a record issued in the cycle of a drop is the next one written, so it takes the flag at once
  assign rec_overflow = overflow_q[issue_slot] || overflow_pending_q || produce_drop;

  assign record_ok = b_record && !b_error;
  assign record_error = b_record && b_error;
  assign rewind_fire = rewind_q && rec_pending_q == '0;
  assign retire = head_q != issue_q && (lost_q[head_slot] || done_q[head_slot]) && !rewind_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      issue_q <= '0;
      front_q <= '0;
      tail_q <= '0;
      queue_count_q <= '0;
      lost_q <= '0;
      done_q <= '0;
      summary_q <= '0;
      overflow_q <= '0;
      overflow_pending_q <= 1'b0;
      rring_wr_q <= '0;
      rring_rd_q <= '0;
      wr_slot_q <= '0;
      rec_pending_q <= '0;
      rewind_q <= 1'b0;
    end else begin
      rring_rd_q <= rring_rd;

      // production
      if (produce_keep) begin
        lost_q[produce_slot] <= 1'b0;
        done_q[produce_slot] <= 1'b0;
        overflow_q[produce_slot] <= 1'b0;
        summary_q[produce_slot] <= !entry.real_item && entry.note.kind == NoteSummary;
      end
      if (latch_busy_q && latch_beat_q == 2'd2) tail_q <= tail_q + PtrW'(1);
      queue_count_q <= queue_count_q + QueueCountW'(produce_keep)
          - QueueCountW'((rec_issue || step_skip || step_drop) && issue_first);

      // issue
      if (rec_issue) begin
        overflow_q[issue_slot] <= rec_overflow;
        wr_slot_q <= wr_slot_q + RingIdxW'(1);
      end
      if (rec_issue || step_skip || step_drop) begin
        issue_q <= issue_q + PtrW'(1);
        if (issue_first) front_q <= front_q + PtrW'(1);
      end
      if (step_drop) lost_q[issue_slot] <= 1'b1;
      rec_pending_q <= rec_pending_q + (QueueCountW + 1)'(rec_issue) - (QueueCountW + 1)'(b_record);

      // overflow flag for the next record written
      if ((produce_drop && !rec_issue) || step_drop || (record_error && overflow_q[b_slot])) begin
        overflow_pending_q <= 1'b1;
      end else if (rec_issue) begin
        overflow_pending_q <= 1'b0;
      end

      // responses
      if (record_error) begin
        lost_q[b_slot] <= 1'b1;
        rewind_q <= 1'b1;
      end else if (record_ok && !rewind_q) begin
        done_q[b_slot] <= 1'b1;
        rring_wr_q <= rring_wr_q + RingIdxW'(1);
      end

      // rewrite from the failed slot once the cell's record writes are answered
      if (rewind_fire) begin
        rewind_q  <= 1'b0;
        issue_q   <= head_q;
        wr_slot_q <= rring_wr_q;
      end

      if (retire) begin
        head_q <= head_q + PtrW'(1);
        lost_q[head_slot] <= 1'b0;
        done_q[head_slot] <= 1'b0;
      end
    end
  end

  assign rring_wr = rring_wr_q;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_item_done <= 1'b0;
      evt_summary_written <= 1'b0;
      evt_desc_error <= 1'b0;
      evt_alloc_error <= 1'b0;
      evt_read_error <= 1'b0;
      evt_write_error <= 1'b0;
      evt_expired <= 1'b0;
      evt_dropped <= 1'b0;
      evt_report_error <= 1'b0;
    end else begin
      evt_item_done <= produce && normal_item;
      evt_summary_written <= record_ok && !rewind_q && summary_q[b_slot];
      evt_desc_error <= produce && record_type == RecDescError;
      evt_alloc_error <= produce && item_record && status[StatusInvalid];
      evt_read_error <= produce && item_record && status[StatusReadError];
      evt_write_error <= produce && item_record && status[StatusWriteError];
      evt_expired <= produce && item_record && status[StatusExpired];
      evt_dropped <= produce_drop || step_drop;
      evt_report_error <= record_error;
    end
  end

  assign busy = !entry_empty || latch_busy_q || tail_q != head_q || queue_count_q != '0 ||
      !resp_empty || rewind_q || !est_empty || !gain_empty || !stat_empty || !done_empty;

  logic unused_done;
  assign unused_done = done_full;

endmodule
