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
  localparam int unsigned QueueDepth = QueueRamDepth + 2;
  localparam int unsigned RingLog2 = 2;
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned OutW = 4;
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

  always_comb begin
    if (axi_bvalid) assume (issued_q[axi_bid] != '0);
    if (bvalid_past_q) assume (axi_bvalid && axi_bid == bid_past_q && axi_bresp == bresp_past_q);
  end

  // counters of the checks
  logic [NumCells-1:0][SeqW-1:0] answered_q;
  logic [NumCells-1:0][SeqW-1:0] okay_q;
  logic [NumCells-1:0][SeqW-1:0] drops_q;
  logic [NumCells-1:0][SeqW-1:0] last_number_q;
  logic [NumCells-1:0] any_written_q;
  logic [BeatW-1:0] beat_q;
  logic [SeqW-1:0] w_seq_q;
  logic w_overflow_q;
  cell_t w_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      produced_q <= '0;
      answered_q <= '0;
      okay_q <= '0;
      drops_q <= '0;
      issued_q <= '0;
      rd_index_q <= '0;
      last_number_q <= '0;
      any_written_q <= '0;
      beat_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        produced_q[c] <= produced_q[c] + SeqW'(det_valid && det_cell == cell_t'(c))
            + SeqW'(host_take && host_cell == cell_t'(c));
        answered_q[c] <= answered_q[c] + SeqW'(b_take && axi_bid == cell_t'(c));
        okay_q[c] <= okay_q[c] + SeqW'(b_take && axi_bid == cell_t'(c) && axi_bresp == 2'b00);
        drops_q[c] <= drops_q[c] + SeqW'(ctl.dropped[c]);
        issued_q[c] <= issued_q[c] + OutW'(aw_take && axi_awid == cell_t'(c))
            - OutW'(b_take && axi_bid == cell_t'(c));
        if (read_step[c] && rd_index_q[c] != ctl.wr_index[c]) rd_index_q[c] <= rd_index_q[c] + 1'b1;
      end
      if (w_take) beat_q <= beat_q + BeatW'(1);
      if (w_take && beat_q == BeatW'(1)) begin
        last_number_q[axi_wdata[SeqW]] <= axi_wdata[SeqW-1:0];
        any_written_q[axi_wdata[SeqW]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && beat_q == '0) begin
      w_seq_q <= axi_wdata[31:16];
      w_overflow_q <= axi_wdata[8];
      w_cell_q <= axi_wdata[9];
    end
  end

  // properties
  logic [SeqW-1:0] number;
  logic [SeqW-1:0] expected_number;
  cell_t number_cell;
  assign number = axi_wdata[SeqW-1:0];
  assign number_cell = axi_wdata[SeqW];
  assign expected_number = any_written_q[number_cell] ? last_number_q[number_cell] + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (w_take && beat_q == BeatW'(1)) begin
        ap_sequence : assert (w_seq_q == number && w_cell_q == number_cell);
        ap_in_order : assert (number - expected_number < SeqW'(16'h8000));
        ap_produced : assert (number - produced_q[number_cell] >= SeqW'(16'h8000));
        ap_overflow : assert (w_overflow_q == (number != expected_number));
      end
    end
  end

  // reachability of the interesting cases
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_overflow_written : cover (w_take && beat_q == BeatW'(1) && w_overflow_q);
      cp_two_in_one_cycle : cover (det_valid && host_take && det_cell == host_cell);
      cp_ring_full :
      cover (u_rpt.g_cell[0].u_cell.first_valid && !u_rpt.g_cell[0].u_cell.ring_room_one);
      cp_error_response : cover (b_take && axi_bresp != 2'b00);
      cp_queue_full : cover (32'(u_rpt.g_cell[0].u_cell.count_q) == 32'(QueueDepth));
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        if (!ctl.wr_pending[c]) begin
          ap_conserved :
          assert (produced_q[c] == answered_q[c] + drops_q[c] + SeqW'(ctl.dropped[c]));
        end
        ap_wr_index : assert (ctl.wr_index[c] == okay_q[c]);
        ap_one_outstanding : assert (issued_q[c] <= OutW'(1));
        if (axi_awvalid && axi_awid == cell_t'(c)) begin
          ap_write_slot :
          assert (axi_awaddr == ctl.ring_base[c] + (AxiAddrW'(ctl.wr_index[c][RingLog2-1:0]) << 5));
        end
        ap_accounted : assert (produced_q[c] - answered_q[c] - drops_q[c] <= SeqW'(InFlightMax));
        ap_stage_bound : assert (u_rpt.g_cell[c].u_cell.stage_level_q <= 2'd2);
        ap_ram_bound : assert (32'(u_rpt.g_cell[c].u_cell.ram_level_q) <= 32'(QueueRamDepth));
        ap_queue_bound : assert (32'(u_rpt.g_cell[c].u_cell.count_q) <= 32'(QueueDepth));
      end
    end
  end

endmodule
