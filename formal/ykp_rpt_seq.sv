module ykp_rpt_seq
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic det_valid,
    input cell_t det_cell,
    input rec_type_e det_type,
    input logic host_valid,
    input cell_t host_cell,
    input logic [NumCells-1:0] read_step,
    input logic axi_awready,
    input logic axi_wready,
    input logic axi_bvalid,
    input logic [0:0] axi_bid,
    input logic [1:0] axi_bresp
);

  localparam int unsigned QueueRamDepth = 2;
  localparam int unsigned QueueDepth = QueueRamDepth + 4;
  localparam int unsigned RingLog2 = 3;
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned OutW = 4;
  localparam int unsigned OutMax = 4;
  localparam int unsigned InFlightMax = QueueDepth + 5;

  ykp_rec_if rec ();
  ykp_rpt_ctl_if ctl ();

  logic [0:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic [63:0] axi_wdata;
  logic [7:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_bready;

  ykp_rpt #(
      .QueueRamDepth(QueueRamDepth)
  ) u_rpt (
      .clk        (clk),
      .rst_n      (rst_n),
      .rec        (rec.rpt),
      .ctl        (ctl.rpt),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awqos  (axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // every record carries its cell and production number in word 1
  logic [NumCells-1:0][SeqW-1:0] produced_q;
  logic host_take;
  logic [SeqW-1:0] det_number;
  logic [SeqW-1:0] host_number;

  assign host_take   = host_valid && rec.host_ready;
  assign det_number  = produced_q[det_cell];
  assign host_number = produced_q[host_cell] + SeqW'(det_valid && det_cell == host_cell);

  always_comb begin
    rec.det_valid = det_valid;
    rec.det_cell = det_cell;
    rec.det_rec = '0;
    rec.det_rec.rec_type = det_type;
    rec.det_rec.payload[0][SeqW-1:0] = det_number;
    rec.det_rec.payload[0][SeqW] = det_cell;
    rec.host_valid = host_valid;
    rec.host_cell = host_cell;
    rec.host_rec = '0;
    rec.host_rec.rec_type = RecDescError;
    rec.host_rec.payload[0][SeqW-1:0] = host_number;
    rec.host_rec.payload[0][SeqW] = host_cell;
  end

  // a small ring per cell, read by software at any pace
  logic [NumCells-1:0][RingIdxW-1:0] rd_index_q;
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.ring_base[c] = AxiAddrW'(c) << 12;
      ctl.ring_log2[c] = RingLog2W'(RingLog2);
      ctl.rd_index[c]  = rd_index_q[c];
      // an abort would rewrite the summary status bits that carry the production number here
      ctl.cell_abort[c] = 1'b0;
    end
  end

  // write responses only for writes issued, held until taken
  logic [NumCells-1:0][OutW-1:0] issued_q;
  logic aw_take;
  logic w_take;
  logic b_take;
  assign aw_take = axi_awvalid && axi_awready;
  assign w_take  = axi_wvalid && axi_wready;
  assign b_take  = axi_bvalid && axi_bready;

  logic bvalid_past_q;
  logic [0:0] bid_past_q;
  logic [1:0] bresp_past_q;
  always_ff @(posedge clk) begin
    bvalid_past_q <= rst_n && axi_bvalid && !axi_bready;
    bid_past_q <= axi_bid;
    bresp_past_q <= axi_bresp;
  end

  // a response follows the last data beat of its write
  logic [NumCells-1:0][OutW-1:0] wdone_q;
  always_comb begin
    if (axi_bvalid) assume (issued_q[axi_bid] != '0 && wdone_q[axi_bid] != '0);
    if (bvalid_past_q) assume (axi_bvalid && axi_bid == bid_past_q && axi_bresp == bresp_past_q);
  end

  // first cycle of each write address
  logic aw_wait_q;
  logic aw_new;
  assign aw_new = axi_awvalid && !aw_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) aw_wait_q <= 1'b0;
    else aw_wait_q <= axi_awvalid && !axi_awready;
  end

  // Each write is answered in order. An error response that counts loses its record, and the
  // writes raised up to its cycle are made again, their own responses skipped.
  logic [NumCells-1:0][SeqW-1:0] counted_q;
  logic [NumCells-1:0][RingIdxW-1:0] commit_q;
  logic [NumCells-1:0][SeqW-1:0] drops_q;
  logic [NumCells-1:0][SeqW-1:0] last_number_q;
  logic [NumCells-1:0] any_counted_q;
  logic [NumCells-1:0] rewritten_q;
  logic [NumCells-1:0][OutW-1:0] sent_q;
  logic [NumCells-1:0][OutW-1:0] skip_q;
  logic [NumCells-1:0][2:0] head_q;
  logic [NumCells-1:0][2:0] tail_q;
  logic [NumCells-1:0][7:0][SeqW:0] written_q;
  logic [BeatW-1:0] beat_q;
  logic [SeqW-1:0] w_seq_q;
  logic w_overflow_q;
  cell_t w_cell_q;

  logic [NumCells-1:0] response;
  logic [NumCells-1:0] counted;
  logic [NumCells-1:0][OutW-1:0] sent_now;
  for (genvar c = 0; c < NumCells; c++) begin : g_flow
    assign response[c] = b_take && axi_bid == cell_t'(c);
    assign counted[c] = response[c] && skip_q[c] == '0;
    assign sent_now[c] = sent_q[c] + OutW'(aw_new && axi_awid == cell_t'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      produced_q <= '0;
      counted_q <= '0;
      commit_q <= '0;
      drops_q <= '0;
      issued_q <= '0;
      wdone_q <= '0;
      sent_q <= '0;
      skip_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      rd_index_q <= '0;
      last_number_q <= '0;
      any_counted_q <= '0;
      rewritten_q <= '0;
      beat_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        produced_q[c] <= produced_q[c] + SeqW'(det_valid && det_cell == cell_t'(c))
            + SeqW'(host_take && host_cell == cell_t'(c));
        drops_q[c] <= drops_q[c] + SeqW'(ctl.dropped[c]);
        issued_q[c] <= issued_q[c] + OutW'(aw_take && axi_awid == cell_t'(c)) - OutW'(response[c]);
        wdone_q[c] <= wdone_q[c] + OutW'(w_take && axi_wlast && w_cell_q == cell_t'(c))
            - OutW'(response[c]);
        sent_q[c] <= sent_now[c] - OutW'(response[c]);
        if (counted[c] && axi_bresp != 2'b00) skip_q[c] <= sent_now[c] - OutW'(1);
        else if (response[c] && skip_q[c] != '0) skip_q[c] <= skip_q[c] - OutW'(1);
        if (counted[c]) begin
          counted_q[c] <= counted_q[c] + SeqW'(1);
          last_number_q[c] <= written_q[c][head_q[c]][SeqW-1:0];
          any_counted_q[c] <= 1'b1;
        end
        if (counted[c] && axi_bresp == 2'b00) commit_q[c] <= commit_q[c] + RingIdxW'(1);
        if (response[c]) head_q[c] <= head_q[c] + 3'd1;
        if (response[c] && skip_q[c] != '0) rewritten_q[c] <= 1'b1;
        if (w_take && beat_q == BeatW'(1) && axi_wdata[SeqW] == c[0]) tail_q[c] <= tail_q[c] + 3'd1;
        if (read_step[c] && rd_index_q[c] != ctl.wr_index[c]) rd_index_q[c] <= rd_index_q[c] + 1'b1;
      end
      if (w_take) beat_q <= beat_q + BeatW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && beat_q == '0) begin
      w_seq_q <= axi_wdata[31:16];
      w_overflow_q <= axi_wdata[8];
      w_cell_q <= axi_wdata[9];
    end
    if (w_take && beat_q == BeatW'(1)) begin
      written_q[axi_wdata[SeqW]][tail_q[axi_wdata[SeqW]]] <= {w_overflow_q, axi_wdata[SeqW-1:0]};
    end
  end

  // properties
  logic [SeqW-1:0] number;
  cell_t number_cell;
  assign number = axi_wdata[SeqW-1:0];
  assign number_cell = axi_wdata[SeqW];

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (w_take && beat_q == BeatW'(1)) begin
        ap_sequence : assert (w_seq_q == number && w_cell_q == number_cell);
        ap_produced : assert (number - produced_q[number_cell] >= SeqW'(16'h8000));
      end
    end
  end

  // reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_overflow_kept : cover (u_rpt.g_cell[0].u_cell.accept_first && u_rpt.g_cell[0].u_cell.overflow_q);
      cp_two_in_one_cycle : cover (det_valid && host_take && det_cell == host_cell);
      cp_ring_full :
      cover (u_rpt.g_cell[0].u_cell.first_valid && !u_rpt.g_cell[0].u_cell.ring_room_one);
      cp_error_response : cover (b_take && axi_bresp != 2'b00);
      cp_queue_full : cover (32'(u_rpt.g_cell[0].u_cell.count_q) == 32'(QueueDepth));
      cp_three_outstanding : cover (sent_q[0] == OutW'(3));
      cp_error_behind : cover (counted[0] && axi_bresp != 2'b00 && sent_now[0] > OutW'(1));
      cp_skipped : cover (response[0] && skip_q[0] != '0);
      cp_rewrite_answered : cover (counted[0] && rewritten_q[0]);
      cp_overflow_written : cover (aw_new && axi_awid == 1'b0 && axi_wdata[8]);
      cp_overflow_lost : cover (counted[0] && axi_bresp != 2'b00 && g_cell[0].resp_overflow);
      cp_overflow_after_loss :
      cover (counted[0] && axi_bresp == 2'b00 && g_cell[0].resp_overflow && g_cell[0].flag_lost_q);
      cp_overflow_stale_answered :
      cover (counted[0] && axi_bresp == 2'b00 && g_cell[0].resp_overflow && g_cell[0].resp_stale);
      cp_overflow_after_stale :
      cover (aw_new && axi_awid == 1'b0 && axi_wdata[8] && g_cell[0].stale_answered_q);
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [SeqW-1:0] resp_number;
    logic resp_overflow;
    logic [SeqW-1:0] expected_number;
    assign resp_number = written_q[c][head_q[c]][SeqW-1:0];
    assign resp_overflow = written_q[c][head_q[c]][SeqW];
    assign expected_number = any_counted_q[c] ? last_number_q[c] + 1'b1 : '0;

    // The overflow flag is pending from a drop until a write that carries it, and whose awvalid
    // rose after the cycle of the last drop, is answered OKAY. Writes are marked stale by a drop
    // in the order in which their addresses are raised, which is the order of their answers.
    logic drop_now;
    logic overflow_pending_q;
    logic flag_lost_q;
    logic stale_answered_q;
    logic [2:0] aw_tail_q;
    logic [7:0] stale_q;
    logic resp_stale;
    assign drop_now   = u_rpt.g_cell[c].u_cell.drop_count != '0;
    assign resp_stale = stale_q[head_q[c]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        overflow_pending_q <= 1'b0;
        flag_lost_q <= 1'b0;
        stale_answered_q <= 1'b0;
        aw_tail_q <= '0;
        stale_q <= '0;
      end else begin
        if (drop_now) overflow_pending_q <= 1'b1;
        else if (counted[c] && axi_bresp == 2'b00 && resp_overflow && !resp_stale)
          overflow_pending_q <= 1'b0;
        if (counted[c] && axi_bresp != 2'b00 && resp_overflow) flag_lost_q <= 1'b1;
        if (drop_now) stale_q <= '1;
        if (aw_new && axi_awid == cell_t'(c)) begin
          stale_q[aw_tail_q] <= drop_now;
          aw_tail_q <= aw_tail_q + 3'd1;
        end
        // a flagged write answered OKAY after a later drop, with no drop and no write of the
        // cell since
        if (drop_now || (aw_new && axi_awid == cell_t'(c))) stale_answered_q <= 1'b0;
        else if (counted[c] && axi_bresp == 2'b00 && resp_overflow && resp_stale)
          stale_answered_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        if (!ctl.wr_pending[c]) begin
          ap_conserved :
          assert (produced_q[c] == counted_q[c] + drops_q[c] + SeqW'(ctl.dropped[c]));
        end
        if (counted[c]) begin
          ap_answered : assert (head_q[c] != tail_q[c]);
          ap_in_order : assert (resp_number - expected_number < SeqW'(16'h8000));
        end
        ap_wr_index : assert (ctl.wr_index[c] == commit_q[c]);
        ap_outstanding : assert (sent_q[c] <= OutW'(OutMax));
        if (aw_new && axi_awid == cell_t'(c)) begin
          ap_overflow : assert (axi_wdata[8] == overflow_pending_q);
          ap_write_slot :
          assert (skip_q[c] == '0 && axi_awaddr == ctl.ring_base[c]
              + (AxiAddrW'(RingLog2'(commit_q[c][RingLog2-1:0] + RingLog2'(sent_q[c]))) << 5));
        end
        ap_accounted : assert (produced_q[c] - counted_q[c] - drops_q[c] <= SeqW'(InFlightMax));
        ap_stage_bound : assert (u_rpt.g_cell[c].u_cell.stage_level_q <= 2'd2);
        ap_ram_bound : assert (32'(u_rpt.g_cell[c].u_cell.ram_level_q) <= 32'(QueueRamDepth));
        ap_queue_bound : assert (32'(u_rpt.g_cell[c].u_cell.count_q) <= 32'(QueueDepth));
      end
    end
  end

endmodule
