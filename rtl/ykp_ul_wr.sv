module ykp_ul_wr
  import ykp_ul_pkg::*;
#(
    parameter int unsigned OutBeats = 64,
    parameter int unsigned EntryDepth = 16,
    parameter int unsigned ItemLimit = 4,
    parameter int unsigned QueueRecords = 8,
    parameter int unsigned RecordWrites = 8,
    parameter int unsigned RespDepth = 16
) (
    input logic clk,
    input logic rst_n,

    output logic [AxiIdW-1:0] awid,
    output logic [AxiAddrW-1:0] awaddr,
    output logic [AxiLenW-1:0] awlen,
    output logic [2:0] awsize,
    output logic [1:0] awburst,
    output logic awlock,
    output logic [3:0] awcache,
    output logic [2:0] awprot,
    output logic [3:0] awqos,
    output logic awvalid,
    input logic awready,
    output logic [AxiDataW-1:0] wdata,
    output logic [AxiStrbW-1:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input logic wready,
    input logic [AxiIdW-1:0] bid,
    input logic [1:0] bresp,
    input logic bvalid,
    output logic bready,

    ykp_ul_item_if.wr item,
    ykp_ul_note_if.wr note,
    ykp_ul_out_if.wr out,
    ykp_ul_est_if.wr est,
    ykp_ul_gain_if.wr gain,
    ykp_ul_rdstat_if.wr rdstat,
    ykp_ul_ctl_if.wr ctl,
    ykp_ul_evt_if.wr evt
);

  localparam int unsigned PtrW = $clog2(OutBeats);
  localparam int unsigned RecPtrW = $clog2(QueueRecords + RecordWrites) + 2;
  localparam int unsigned StartW = PtrW > RecPtrW ? PtrW : RecPtrW;

  // output bursts
  logic head_valid;
  cell_t head_cell;
  addr_t head_addr;
  logic [3:0] head_beats;
  logic [PtrW-1:0] head_start;
  logic head_item_last;
  logic [3:0] head_rest;
  logic head_take;
  logic head_drop;
  logic free_valid;
  logic [3:0] free_beats;
  logic out_rd_en;
  logic [PtrW-1:0] out_rd_addr;
  beat_t out_rd_data;
  logic [NumCells-1:0] out_busy;

  ykp_ul_wr_out #(
      .Beats(OutBeats)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (ctl.abort),
      .out           (out),
      .head_valid    (head_valid),
      .head_cell     (head_cell),
      .head_addr     (head_addr),
      .head_beats    (head_beats),
      .head_start    (head_start),
      .head_item_last(head_item_last),
      .head_rest     (head_rest),
      .head_take     (head_take),
      .head_drop     (head_drop),
      .free_valid    (free_valid),
      .free_beats    (free_beats),
      .ram_rd_en     (out_rd_en),
      .ram_rd_addr   (out_rd_addr),
      .ram_rd_data   (out_rd_data),
      .busy          (out_busy)
  );

  // cells
  logic [NumCells-1:0] item_room;
  logic [NumCells-1:0] note_room;
  logic [NumCells-1:0] est_room;
  logic [NumCells-1:0] gain_room;
  logic [NumCells-1:0] stat_room;
  logic [NumCells-1:0] aw_room;
  logic [NumCells-1:0] rec_valid;
  addr_t [NumCells-1:0] rec_addr;
  logic [NumCells-1:0][RecPtrW-1:0] rec_start;
  logic [NumCells-1:0] rec_overflow;
  logic [NumCells-1:0] rec_issue;
  logic [NumCells-1:0] out_issue;
  logic [NumCells-1:0] rec_rd_en;
  logic [RecPtrW-1:0] rec_rd_addr;
  beat_t [NumCells-1:0] rec_rd_data;
  logic [NumCells-1:0] cell_busy;
  logic b_fire;
  logic bready_q;
  logic note_block;

  assign b_fire = bvalid && bready_q;
  assign note_block = item.valid && item.item.cell_id == note.note.cell_id;

  assign item.wr_ready = item_room[item.item.cell_id];
  assign note.ready = note_room[note.note.cell_id] && !note_block;
  assign est.ready = est_room[est.cell_id] || ctl.abort[est.cell_id];
  assign gain.ready = gain_room[gain.cell_id] || ctl.abort[gain.cell_id];
  assign rdstat.ready = stat_room[rdstat.cell_id] || ctl.abort[rdstat.cell_id];

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    ykp_ul_wr_cell #(
        .EntryDepth  (EntryDepth),
        .ItemLimit   (ItemLimit),
        .QueueRecords(QueueRecords),
        .RecordWrites(RecordWrites),
        .RespDepth   (RespDepth)
    ) u_cell (
        .clk                (clk),
        .rst_n              (rst_n),
        .cell_abort         (ctl.abort[c]),
        .item_push          (item.fire && item.item.cell_id == cell_t'(c)),
        .item_tag           (item.item.tag),
        .item_alloc         (item.item.alloc),
        .item_slot          (item.item.slot),
        .item_room          (item_room[c]),
        .note_push          (note.valid && note.ready && note.note.cell_id == cell_t'(c)),
        .note               (note.note),
        .note_room          (note_room[c]),
        .est_push           (est.valid && est.ready && est.cell_id == cell_t'(c)),
        .est                (est.est),
        .est_room           (est_room[c]),
        .gain_push          (gain.valid && gain.ready && gain.cell_id == cell_t'(c)),
        .gain               (gain.gain),
        .gain_room          (gain_room[c]),
        .stat_push          (rdstat.valid && rdstat.ready && rdstat.cell_id == cell_t'(c)),
        .stat_error         (rdstat.error),
        .stat_room          (stat_room[c]),
        .out_issue          (out_issue[c]),
        .out_item_last      (head_item_last),
        .aw_room            (aw_room[c]),
        .rec_valid          (rec_valid[c]),
        .rec_addr           (rec_addr[c]),
        .rec_start          (rec_start[c]),
        .rec_overflow       (rec_overflow[c]),
        .rec_issue          (rec_issue[c]),
        .b_valid            (b_fire && bid == AxiIdW'(c)),
        .b_error            (bresp[1]),
        .ram_rd_en          (rec_rd_en[c]),
        .ram_rd_addr        (rec_rd_addr),
        .ram_rd_data        (rec_rd_data[c]),
        .rring_base         (ctl.rring_base[c]),
        .rring_log2         (ctl.rring_log2[c]),
        .rring_rd           (ctl.rring_rd[c]),
        .rring_wr           (ctl.rring_wr[c]),
        .evt_item_done      (evt.item_done[c]),
        .evt_summary_written(evt.summary_written[c]),
        .evt_desc_error     (evt.desc_error[c]),
        .evt_alloc_error    (evt.alloc_error[c]),
        .evt_read_error     (evt.read_error[c]),
        .evt_write_error    (evt.write_error[c]),
        .evt_expired        (evt.expired[c]),
        .evt_dropped        (evt.dropped[c]),
        .evt_report_error   (evt.report_error[c]),
        .busy               (cell_busy[c])
    );
  end

  // address arbitration: cells in turn, and within a cell outputs and records in turn
  logic aw_free;
  logic job_room;
  logic [NumCells-1:0] want_out;
  logic [NumCells-1:0] want;
  cell_t pick;
  cell_t last_cell_q;
  logic [NumCells-1:0] last_rec_q;
  logic pick_rec;
  logic grant;

  assign aw_free   = !awvalid || awready;
  assign head_drop = head_valid && ctl.abort[head_cell] && job_room;

  for (genvar c = 0; c < NumCells; c++) begin : g_want
    assign want_out[c] = head_valid && head_cell == cell_t'(c) && !ctl.abort[c] && aw_room[c];
    assign want[c] = want_out[c] || (rec_valid[c] && aw_room[c]);
  end

  always_comb begin
    if (want == '1) pick = ~last_cell_q;
    else pick = want[1] ? cell_t'(1) : cell_t'(0);
  end

  assign pick_rec = rec_valid[pick] && (!want_out[pick] || !last_rec_q[pick]);
  assign grant = aw_free && job_room && !head_drop && want != '0;
  assign head_take = grant && !pick_rec;

  for (genvar c = 0; c < NumCells; c++) begin : g_issue
    assign rec_issue[c] = grant && pick_rec && pick == cell_t'(c);
    assign out_issue[c] = head_take && pick == cell_t'(c);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      awid <= '0;
      awaddr <= '0;
      awlen <= '0;
      last_cell_q <= cell_t'(1);
      last_rec_q <= '0;
    end else if (grant) begin
      awvalid <= 1'b1;
      awid <= AxiIdW'(pick);
      awaddr <= pick_rec ? rec_addr[pick] : head_addr;
      awlen <= pick_rec ? AxiLenW'(RecordBeats - 1) : AxiLenW'(head_beats - 4'd1);
      last_cell_q <= pick;
      last_rec_q[pick] <= pick_rec;
    end else if (awready) begin
      awvalid <= 1'b0;
    end
  end

  assign awsize  = 3'(AxiSize);
  assign awburst = 2'b01;
  assign awlock  = 1'b0;
  assign awcache = 4'b0011;
  assign awprot  = 3'b000;
  assign awqos   = 4'd0;

  // write data in address order
  logic data_idle;

  ykp_ul_wr_data #(
      .OutBeats(OutBeats),
      .RecPtrW (RecPtrW)
  ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_push    (grant || head_drop),
      .job_record  (grant && pick_rec),
      .job_cell    (head_drop ? head_cell : pick),
      .job_start   (pick_rec ? StartW'(rec_start[pick]) : StartW'(head_start)),
      .job_beats   (head_drop ? head_rest : (pick_rec ? 4'(RecordBeats) : head_beats)),
      .job_overflow(rec_overflow[pick]),
      .job_skip    (head_drop),
      .job_room    (job_room),
      .out_rd_en   (out_rd_en),
      .out_rd_addr (out_rd_addr),
      .out_rd_data (out_rd_data),
      .free_valid  (free_valid),
      .free_beats  (free_beats),
      .rec_rd_en   (rec_rd_en),
      .rec_rd_addr (rec_rd_addr),
      .rec_rd_data (rec_rd_data),
      .wdata       (wdata),
      .wstrb       (wstrb),
      .wlast       (wlast),
      .wvalid      (wvalid),
      .wready      (wready),
      .idle        (data_idle)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) bready_q <= 1'b0;
    else bready_q <= 1'b1;
  end

  assign bready = bready_q;

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign ctl.wr_busy[c] = cell_busy[c] || out_busy[c];
  end

  logic unused_wr;
  assign unused_wr = ^{data_idle, bresp[0], item.item};

endmodule
