module ykp_rpt_chk
  import ykp_pkg::*;
#(
    parameter int unsigned QueueRamDepth = 64,
    parameter int unsigned QueueOutDepth = 4,
    parameter int unsigned QueueDepth = QueueRamDepth + QueueOutDepth
) (
    input logic clk,
    input logic rst_n,

    input logic det_valid,
    input cell_t det_cell,
    input rec_type_e det_type,
    input logic det_valid_q,
    input logic [2:0] det_status_q,
    input logic host_valid,
    input logic host_ready,
    input cell_t host_cell,
    input record_t host_rec,

    input logic [NumCells-1:0][AxiAddrW-1:0] ring_base,
    input logic [NumCells-1:0][RingLog2W-1:0] ring_log2,
    input logic [NumCells-1:0] cell_abort,
    input logic [NumCells-1:0][RingIdxW-1:0] wr_index,
    input logic [NumCells-1:0] written,
    input logic [NumCells-1:0] dropped,
    input logic [NumCells-1:0] axi_error,
    input logic [NumCells-1:0] wr_pending,

    input logic [0:0] axi_awid,
    input logic [39:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [63:0] axi_wdata,
    input logic axi_wlast,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic [0:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    input logic axi_bready,

    input logic [NumCells-1:0][$clog2(QueueDepth+1)-1:0] queue_count,
    input logic [NumCells-1:0][1:0] drop_total,
    input logic [NumCells-1:0] drop_now,
    input logic [NumCells-1:0][1:0] stage_level,
    input logic [NumCells-1:0][$clog2(QueueRamDepth):0] ram_level,
    input logic [NumCells-1:0][$clog2(QueueOutDepth):0] out_level,
    input logic [NumCells-1:0] ram_read,
    input logic [NumCells-1:0][1:0] read_pipe,
    input logic [NumCells-1:0][1:0] intake_valid,
    input logic [NumCells-1:0][SeqW-1:0] intake_seq
);

  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned OutW = 8;

  logic aw_accept;
  logic w_accept;
  logic b_accept;
  assign aw_accept = axi_awvalid && axi_awready;
  assign w_accept  = axi_wvalid && axi_wready;
  assign b_accept  = axi_bvalid && axi_bready;

  // reset
  ap_reset_outputs :
  assert property (@(posedge clk)
      !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready && !host_ready);

  ap_reset_first_cycle :
  assert property (@(posedge clk) !rst_n |=> !axi_awvalid && !axi_wvalid && !axi_bready);

  // host handshake
  ap_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && !host_ready |=> host_valid && $stable(
      host_cell
  ) && $stable(
      host_rec
  ));

  // aw and w channels
  ap_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awid
  ) && $stable(
      axi_awlen
  ));

  ap_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wlast
  ));

  ap_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awlen == 8'd3);

  ap_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awaddr[4:0] == '0);

  // bursts: address first, four beats, last on the fourth
  logic [BeatW-1:0] beat_q;
  logic aw_ahead_q;
  cell_t aw_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      aw_ahead_q <= 1'b0;
      aw_cell_q <= '0;
    end else begin
      if (w_accept) beat_q <= beat_q + BeatW'(1);
      if (aw_accept) aw_cell_q <= axi_awid;
      if (aw_accept && !(w_accept && axi_wlast)) aw_ahead_q <= 1'b1;
      else if (w_accept && axi_wlast && !aw_accept) aw_ahead_q <= 1'b0;
    end
  end

  ap_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid |-> axi_wlast == (beat_q == BeatW'(RecordBeats - 1)));

  ap_aw_not_after_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && beat_q == '0 |-> axi_awvalid || aw_ahead_q);

  ap_w_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_accept && beat_q == '0 |-> axi_wdata[9] == (axi_awvalid ? axi_awid : aw_cell_q));

  // responses only for writes issued
  logic [NumCells-1:0][OutW-1:0] outstanding_q;
  always_ff @(posedge clk) begin
    if (!rst_n) outstanding_q <= '0;
    else begin
      for (int c = 0; c < NumCells; c++) begin
        outstanding_q[c] <= outstanding_q[c] + OutW'(aw_accept && axi_awid == cell_t'(c))
            - OutW'(b_accept && axi_bid == cell_t'(c));
      end
    end
  end

  ap_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_accept |-> outstanding_q[axi_bid] != '0);

  // first cycle of each write address
  logic aw_wait_q;
  logic aw_new;
  assign aw_new = axi_awvalid && !aw_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) aw_wait_q <= 1'b0;
    else aw_wait_q <= axi_awvalid && !axi_awready;
  end

  // records: the response that counts for each record follows the rule of the interface
  // specification. An error response counts and loses its record; the writes issued up to the cycle
  // of that response are rewritten, and their own responses are skipped.
  logic [NumCells-1:0][SeqW-1:0] produced_q;
  logic [NumCells-1:0][SeqW-1:0] drops_q;
  cell_t w_cell;
  logic [SeqW-1:0] w_seq;

  assign w_cell = axi_wdata[9];
  assign w_seq  = axi_wdata[31:16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      produced_q <= '0;
      drops_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        produced_q[c] <= produced_q[c] + SeqW'(det_valid && det_cell == cell_t'(c))
            + SeqW'(host_valid && host_ready && host_cell == cell_t'(c));
        drops_q[c] <= drops_q[c] + SeqW'(dropped[c]);
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // sequence numbers follow the order in which records reach the cell
    logic [SeqW-1:0] intake_count_q;
    always_ff @(posedge clk) begin
      if (!rst_n) intake_count_q <= '0;
      else intake_count_q <= intake_count_q + SeqW'(intake_valid[c][0]) + SeqW'(intake_valid[c][1]);
    end

    ap_seq_order :
    assert property (@(posedge clk) disable iff (!rst_n) intake_seq[c] == intake_count_q);

    // writes of the cell in issue order, with the sequence number and overflow flag of each
    logic response;
    logic counted;
    logic [OutW-1:0] sent_q;
    logic [OutW-1:0] sent_now;
    logic [OutW-1:0] skip_q;
    logic [RingIdxW-1:0] commit_q;
    logic [SeqW-1:0] answered_q;
    logic [SeqW-1:0] last_seq_q;
    logic overflow_pending_q;
    logic [2:0] w_head_q;
    logic [2:0] w_tail_q;
    logic [7:0][SeqW:0] w_rec_q;
    logic [2:0] aw_tail_q;
    logic [7:0] w_stale_q;
    logic [SeqW-1:0] resp_seq;
    logic resp_overflow;
    logic resp_clears;

    assign response = b_accept && axi_bid == cell_t'(c);
    assign counted = response && skip_q == '0;
    assign sent_now = sent_q + OutW'(aw_new && axi_awid == cell_t'(c));
    assign resp_seq = w_rec_q[w_head_q][SeqW-1:0];
    assign resp_overflow = w_rec_q[w_head_q][SeqW];
    assign resp_clears = resp_overflow && !w_stale_q[w_head_q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sent_q <= '0;
        skip_q <= '0;
        commit_q <= '0;
        answered_q <= '0;
        last_seq_q <= '1;
        overflow_pending_q <= 1'b0;
        w_head_q <= '0;
        w_tail_q <= '0;
        aw_tail_q <= '0;
        w_stale_q <= '0;
      end else begin
        sent_q <= sent_now - OutW'(response);
        if (counted && axi_bresp != 2'b00) skip_q <= sent_now - OutW'(1);
        else if (response && skip_q != '0) skip_q <= skip_q - OutW'(1);
        if (counted && axi_bresp == 2'b00) commit_q <= commit_q + RingIdxW'(1);
        if (counted) begin
          answered_q <= answered_q + SeqW'(1);
          last_seq_q <= resp_seq;
        end
        if (drop_now[c]) overflow_pending_q <= 1'b1;
        else if (counted && axi_bresp == 2'b00 && resp_clears) overflow_pending_q <= 1'b0;
        if (w_accept && beat_q == '0 && w_cell == cell_t'(c)) w_tail_q <= w_tail_q + 3'd1;
        // a drop in or after the cycle in which a write's awvalid rises came after its issue, so
        // that write can no longer clear the flag
        if (drop_now[c]) w_stale_q <= '1;
        if (aw_new && axi_awid == cell_t'(c)) begin
          w_stale_q[aw_tail_q] <= drop_now[c];
          aw_tail_q <= aw_tail_q + 3'd1;
        end
        if (response) w_head_q <= w_head_q + 3'd1;
      end
    end

    always_ff @(posedge clk) begin
      if (w_accept && beat_q == '0 && w_cell == cell_t'(c)) begin
        w_rec_q[w_tail_q] <= {axi_wdata[8], w_seq};
      end
    end

    ap_response_data :
    assert property (@(posedge clk) disable iff (!rst_n) response |-> w_head_q != w_tail_q);

    ap_seq_increasing :
    assert property (@(posedge clk) disable iff (!rst_n)
        counted |-> resp_seq - last_seq_q != '0 && resp_seq - last_seq_q < SeqW'(1 << (SeqW - 1)));

    // The overflow flag is pending from a drop until a write that carries it, and whose awvalid rose
    // after the cycle of the last drop, is answered OKAY and counted. Exactly the writes raised
    // while it is pending carry it. A write raised in the cycle after the drop was issued in the
    // cycle of the drop.
    ap_overflow_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_new && axi_awid == cell_t'(c) |-> axi_wdata[8] == overflow_pending_q);

    ap_nothing_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
        !wr_pending[c] |-> produced_q[c] == answered_q + drops_q[c] + SeqW'(dropped[c]));

    // the write index counts the successful writes that count, and every write goes to the slot
    // after those already issued
    ap_wr_index :
    assert property (@(posedge clk) disable iff (!rst_n) wr_index[c] == commit_q);

    logic [RingIdxW-1:0] slot_index;
    logic [AxiAddrW-1:0] slot_offset;
    assign slot_index  = (commit_q + RingIdxW'(sent_q)) & ~({RingIdxW{1'b1}} << ring_log2[c]);
    assign slot_offset = AxiAddrW'(slot_index) << 5;

    ap_write_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_new && axi_awid == cell_t'(c)
        |-> skip_q == '0 && axi_awaddr == ring_base[c] + slot_offset);

    ap_written_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        written[c] == $past(counted && axi_bresp == 2'b00)
        && axi_error[c] == $past(counted && axi_bresp != 2'b00));

    ap_abort_summary :
    assert property (@(posedge clk) disable iff (!rst_n)
        det_valid && det_cell == cell_t'(c) && det_type == RecSummary && cell_abort[c]
        |=> det_valid_q && det_status_q != 3'(StatusOk));

    ap_response_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) !(written[c] && axi_error[c]));

    ap_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[c] <= $clog2(
        QueueDepth + 1
    )'(QueueDepth));

    // the stage, memory and output buffer together hold the queue
    ap_stage_bound :
    assert property (@(posedge clk) disable iff (!rst_n) stage_level[c] <= 2'd2);

    ap_ram_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ram_level[c] <= ($clog2(
        QueueRamDepth
    ) + 1)'(QueueRamDepth));

    ap_out_bound :
    assert property (@(posedge clk) disable iff (!rst_n) out_level[c] <= ($clog2(
        QueueOutDepth
    ) + 1)'(QueueOutDepth));

    ap_ram_read :
    assert property (@(posedge clk) disable iff (!rst_n) ram_read[c] |-> ram_level[c] != '0);

    ap_queue_parts :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count[c]) == 32'(stage_level[c]) + 32'(ram_level[c]) + 32'(out_level[c])
        + 32'(read_pipe[c][0]) + 32'(read_pipe[c][1]));

    ap_drop_owed :
    assert property (@(posedge clk) disable iff (!rst_n) drop_total[c] <= 2'd2);

    ap_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) sent_q <= OutW'(QueueOutDepth));
  end

endmodule

bind ykp_rpt ykp_rpt_chk #(
    .QueueRamDepth(QueueRamDepth),
    .QueueOutDepth(QueueOutDepth)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .det_valid   (rec.det_valid),
    .det_cell    (rec.det_cell),
    .det_type    (rec.det_rec.rec_type),
    .det_valid_q (det_valid_q),
    .det_status_q(det_rec_q.payload[0][2:0]),
    .host_valid  (rec.host_valid),
    .host_ready  (rec.host_ready),
    .host_cell   (rec.host_cell),
    .host_rec    (rec.host_rec),
    .ring_base   (ctl.ring_base),
    .ring_log2   (ctl.ring_log2),
    .cell_abort  (ctl.cell_abort),
    .wr_index    (ctl.wr_index),
    .written     (ctl.written),
    .dropped     (ctl.dropped),
    .axi_error   (ctl.axi_error),
    .wr_pending  (ctl.wr_pending),
    .axi_awid    (axi_awid),
    .axi_awaddr  (axi_awaddr),
    .axi_awlen   (axi_awlen),
    .axi_awvalid (axi_awvalid),
    .axi_awready (axi_awready),
    .axi_wdata   (axi_wdata),
    .axi_wlast   (axi_wlast),
    .axi_wvalid  (axi_wvalid),
    .axi_wready  (axi_wready),
    .axi_bid     (axi_bid),
    .axi_bresp   (axi_bresp),
    .axi_bvalid  (axi_bvalid),
    .axi_bready  (axi_bready),
    .queue_count ({g_cell[1].u_cell.count_q, g_cell[0].u_cell.count_q}),
    .drop_total  ({g_cell[1].u_cell.drop_total, g_cell[0].u_cell.drop_total}),
    .drop_now    ({g_cell[1].u_cell.drop_count != '0, g_cell[0].u_cell.drop_count != '0}),
    .stage_level ({g_cell[1].u_cell.stage_level_q, g_cell[0].u_cell.stage_level_q}),
    .ram_level   ({g_cell[1].u_cell.ram_level_q, g_cell[0].u_cell.ram_level_q}),
    .out_level   ({g_cell[1].u_cell.out_level_q, g_cell[0].u_cell.out_level_q}),
    .ram_read    ({g_cell[1].u_cell.ram_read, g_cell[0].u_cell.ram_read}),
    .read_pipe   ({g_cell[1].u_cell.read_pipe_q, g_cell[0].u_cell.read_pipe_q}),
    .intake_valid({g_cell[1].in_valid, g_cell[0].in_valid}),
    .intake_seq  ({g_cell[1].u_cell.seq_q, g_cell[0].u_cell.seq_q})
);
