module ykp_rpt
  import ykp_pkg::*;
#(
    parameter int unsigned QueueRamDepth = 64
) (
    input logic clk,
    input logic rst_n,
    ykp_rec_if.rpt rec,
    ykp_rpt_ctl_if.rpt ctl,
    output logic [0:0] axi_awid,
    output logic [39:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awlock,
    output logic [3:0] axi_awcache,
    output logic [2:0] axi_awprot,
    output logic [3:0] axi_awqos,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [63:0] axi_wdata,
    output logic [7:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [0:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready
);

  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned QueueOutDepth = 4;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned StatusW = $bits(occ_status_e);

  // intake registers
  logic enable_q;
  logic det_valid_q;
  cell_t det_cell_q;
  record_t det_rec_q;
  logic host_valid_q;
  cell_t host_cell_q;
  record_t host_rec_q;
  logic [NumCells-1:0] drop_busy;
  logic [NumCells-1:0] stage_busy;

  // a second drop in one cycle is pulsed a cycle late, so host records wait while one is owed
  assign rec.host_ready = rst_n && enable_q && !host_valid_q && drop_busy == '0 && stage_busy == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      det_valid_q <= 1'b0;
      host_valid_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
      det_valid_q <= rec.det_valid;
      host_valid_q <= rec.host_valid && rec.host_ready;
    end
  end

  // a summary that arrives while its cell is aborting reports the abort, even when the occasion
  // had already ended with status complete
  record_t det_rec;
  always_comb begin
    det_rec = rec.det_rec;
    if (rec.det_rec.rec_type == RecSummary && ctl.cell_abort[rec.det_cell]
        && rec.det_rec.payload[0][StatusW-1:0] == StatusW'(StatusOk)) begin
      det_rec.payload[0][StatusW-1:0] = StatusW'(StatusAborted);
    end
  end

  always_ff @(posedge clk) begin
    det_cell_q <= rec.det_cell;
    det_rec_q  <= det_rec;
    if (rec.host_ready) begin
      host_cell_q <= rec.host_cell;
      host_rec_q  <= rec.host_rec;
    end
  end

  // per-cell queues
  logic [NumCells-1:0] head_valid;
  logic [NumCells-1:0][RecordBeats-1:0][AxiDataW-1:0] head_beats;
  logic [NumCells-1:0][AxiAddrW-1:0] head_addr;
  logic [NumCells-1:0] pop;
  logic [NumCells-1:0] resp_valid;
  logic resp_ok;

  assign resp_ok = axi_bresp == RespOkay;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [1:0] in_valid;
    record_t [1:0] in_rec;

    assign in_valid[0] = det_valid_q && det_cell_q == cell_t'(c);
    assign in_valid[1] = host_valid_q && host_cell_q == cell_t'(c);
    assign in_rec[0] = det_rec_q;
    assign in_rec[1] = host_rec_q;
    assign resp_valid[c] = axi_bvalid && axi_bready && axi_bid == cell_t'(c);

    ykp_rpt_cell #(
        .Cell    (cell_t'(c)),
        .RamDepth(QueueRamDepth),
        .OutDepth(QueueOutDepth)
    ) u_cell (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid),
        .in_rec    (in_rec),
        .ring_base (ctl.ring_base[c]),
        .ring_log2 (ctl.ring_log2[c]),
        .rd_index  (ctl.rd_index[c]),
        .head_valid(head_valid[c]),
        .head_beats(head_beats[c]),
        .head_addr (head_addr[c]),
        .pop       (pop[c]),
        .resp_valid(resp_valid[c]),
        .resp_ok   (resp_ok),
        .wr_index  (ctl.wr_index[c]),
        .written   (ctl.written[c]),
        .dropped   (ctl.dropped[c]),
        .axi_error (ctl.axi_error[c]),
        .pending   (ctl.wr_pending[c]),
        .drop_busy (drop_busy[c]),
        .stage_busy(stage_busy[c])
    );
  end

  // burst writer: address and first beat are raised together, and reset gates the handshakes
  logic aw_valid_q;
  logic w_valid_q;
  logic [BeatW-1:0] beat_q;
  logic [RecordBeats-1:0][AxiDataW-1:0] beats_q;
  cell_t burst_cell_q;
  logic [AxiAddrW-1:0] burst_addr_q;
  cell_t last_cell_q;
  logic start;
  cell_t start_cell;

  assign start = enable_q && !aw_valid_q && !w_valid_q && head_valid != '0;

  always_comb begin
    if (head_valid == '1) start_cell = ~last_cell_q;
    else start_cell = head_valid[1] ? cell_t'(1) : cell_t'(0);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_pop
    assign pop[c] = start && start_cell == cell_t'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      beat_q <= '0;
      last_cell_q <= cell_t'(1);
    end else begin
      if (start) begin
        aw_valid_q <= 1'b1;
        w_valid_q <= 1'b1;
        beat_q <= '0;
        last_cell_q <= start_cell;
      end else begin
        if (axi_awready) aw_valid_q <= 1'b0;
        if (w_valid_q && axi_wready) begin
          beat_q <= beat_q + BeatW'(1);
          if (beat_q == BeatW'(RecordBeats - 1)) w_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      beats_q <= head_beats[start_cell];
      burst_cell_q <= start_cell;
      burst_addr_q <= head_addr[start_cell];
    end else if (w_valid_q && axi_wready) begin
      beats_q <= {AxiDataW'(0), beats_q[RecordBeats-1:1]};
    end
  end

  logic bready_q;
  always_ff @(posedge clk) begin
    if (!rst_n) bready_q <= 1'b0;
    else bready_q <= 1'b1;
  end

  assign axi_awid = burst_cell_q;
  assign axi_awaddr = burst_addr_q;
  assign axi_awlen = 8'(RecordBeats - 1);
  assign axi_awsize = 3'd3;
  assign axi_awburst = 2'b01;
  assign axi_awlock = 1'b0;
  assign axi_awcache = 4'b0011;
  assign axi_awprot = 3'b000;
  assign axi_awqos = 4'b0000;
  assign axi_awvalid = aw_valid_q && rst_n;
  assign axi_wdata = beats_q[0];
  assign axi_wstrb = 8'hFF;
  assign axi_wlast = beat_q == BeatW'(RecordBeats - 1);
  assign axi_wvalid = w_valid_q && rst_n;
  assign axi_bready = bready_q && rst_n;

endmodule
