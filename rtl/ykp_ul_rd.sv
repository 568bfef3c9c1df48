module ykp_ul_rd
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Beats = ReturnBeats,
    parameter int unsigned PieceDepth = 32,
    parameter int unsigned FetchDepth = 4
) (
    input logic clk,
    input logic rst_n,

    output logic [AxiIdW-1:0] arid,
    output logic [AxiAddrW-1:0] araddr,
    output logic [AxiLenW-1:0] arlen,
    output logic [2:0] arsize,
    output logic [1:0] arburst,
    output logic arlock,
    output logic [3:0] arcache,
    output logic [2:0] arprot,
    output logic [3:0] arqos,
    output logic arvalid,
    input logic arready,
    input logic [AxiIdW-1:0] rid,
    input logic [AxiDataW-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,
    output logic rready,

    ykp_ul_fetch_if.rd fetch,
    ykp_ul_item_if.rd item,
    ykp_ul_beat_if.src dmrs,
    ykp_ul_beat_if.src data,
    ykp_ul_rdstat_if.rd rdstat,
    ykp_ul_ctl_if.rd ctl
);

  localparam int unsigned CreditW = $clog2(Beats + 1);
  localparam int unsigned PageBeatsW = 9;
  localparam int unsigned FetchCountW = $clog2(FetchDepth + 1);

  typedef struct packed {
    cell_t cell_id;
    logic  last;
  } fetch_piece_t;

  // grid read order
  logic grid_valid;
  addr_t grid_addr;
  logic [5:0] grid_beats;
  cell_t grid_cell;
  logic grid_data;
  logic [1:0] grid_pass;
  logic grid_pass_last;
  logic grid_item_last;
  logic grid_take;
  logic [NumCells-1:0] gen_busy;

  ykp_ul_rd_gen u_gen (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (ctl.abort),
      .item_valid     (item.valid),
      .item_fire      (item.fire),
      .item           (item.item),
      .item_ready     (item.rd_ready),
      .piece_valid    (grid_valid),
      .piece_addr     (grid_addr),
      .piece_beats    (grid_beats),
      .piece_cell     (grid_cell),
      .piece_data     (grid_data),
      .piece_pass     (grid_pass),
      .piece_pass_last(grid_pass_last),
      .piece_item_last(grid_item_last),
      .piece_take     (grid_take),
      .busy           (gen_busy)
  );

  // return buffer
  logic [CreditW-1:0] credit;
  logic piece_room;
  logic rready_q;
  logic grid_beat;
  logic [NumCells-1:0] buf_busy;

  assign grid_beat = rvalid && rready_q && rid == ReadIdGrid;

  ykp_ul_rd_buf #(
      .Beats     (Beats),
      .PieceDepth(PieceDepth)
  ) u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (ctl.abort),
      .piece_push     (grid_take),
      .piece_cell     (grid_cell),
      .piece_data     (grid_data),
      .piece_pass     (grid_pass),
      .piece_pass_last(grid_pass_last),
      .piece_item_last(grid_item_last),
      .piece_beats    (grid_beats),
      .credit         (credit),
      .piece_room     (piece_room),
      .r_valid        (grid_beat),
      .r_data         (rdata),
      .r_error        (rresp[1]),
      .r_last         (rlast),
      .dmrs           (dmrs),
      .data           (data),
      .rdstat         (rdstat),
      .busy           (buf_busy)
  );

  // host fetches, split at 4 KB; a fetch once taken is read in full
  logic fetch_active_q;
  addr_t fetch_addr_q;
  logic [FetchBeatsW-1:0] fetch_left_q;
  cell_t fetch_cell_q;
  logic [PageBeatsW-1:0] fetch_room;
  logic fetch_final;
  logic [FetchBeatsW-1:0] fetch_beats;
  logic fetch_take;

  assign fetch.req_ready = !fetch_active_q;
  assign fetch_room = PageBeatsW'(PageBytes / AxiStrbW) - PageBeatsW'(fetch_addr_q[11:4]);
  assign fetch_final = PageBeatsW'(fetch_left_q) <= fetch_room;
  assign fetch_beats = fetch_final ? fetch_left_q : fetch_room[FetchBeatsW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_addr_q   <= '0;
      fetch_left_q   <= '0;
      fetch_cell_q   <= '0;
    end else if (fetch.req_valid && !fetch_active_q) begin
      fetch_active_q <= 1'b1;
      fetch_addr_q   <= fetch.req_addr;
      fetch_left_q   <= fetch.req_beats;
      fetch_cell_q   <= fetch.req_cell;
    end else if (fetch_take) begin
      // a piece that is not the last one ends at the page boundary
      if (fetch_final) fetch_active_q <= 1'b0;
      else fetch_addr_q <= {fetch_addr_q[AxiAddrW-1:12] + 1'b1, 8'd0, fetch_addr_q[3:0]};
      fetch_left_q <= fetch_left_q - fetch_beats;
    end
  end

  // fetch pieces in flight, answered in order on their own ID
  fetch_piece_t track_in;
  fetch_piece_t track_head;
  logic track_empty;
  logic track_full;
  logic host_beat;
  logic host_end;

  assign host_beat = rvalid && rready_q && rid == ReadIdHost;
  assign host_end = host_beat && rlast;
  assign track_in.cell_id = fetch_cell_q;
  assign track_in.last = fetch_final;

  ykp_fe_fifo #(
      .Width($bits(fetch_piece_t)),
      .Depth(FetchDepth)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (fetch_take),
      .push_data(track_in),
      .pop      (host_end),
      .pop_data (track_head),
      .empty    (track_empty),
      .full     (track_full)
  );

  logic  rsp_valid_q;
  beat_t rsp_data_q;
  logic  rsp_error_q;
  logic  rsp_last_q;
  cell_t rsp_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_data_q  <= '0;
      rsp_error_q <= 1'b0;
      rsp_last_q  <= 1'b0;
      rsp_cell_q  <= '0;
    end else begin
      rsp_valid_q <= host_beat;
      if (host_beat) begin
        rsp_data_q  <= rdata;
        rsp_error_q <= rresp[1];
        rsp_last_q  <= rlast && track_head.last;
        rsp_cell_q  <= track_head.cell_id;
      end
    end
  end

  assign fetch.rsp_valid = rsp_valid_q;
  assign fetch.rsp_data  = rsp_data_q;
  assign fetch.rsp_error = rsp_error_q;
  assign fetch.rsp_last  = rsp_last_q;
  assign fetch.rsp_cell  = rsp_cell_q;

  // address channel, taking the two sources in turn
  logic ar_free;
  logic grid_want;
  logic fetch_want;
  logic pick_fetch;
  logic last_fetch_q;

  assign ar_free = !arvalid || arready;
  assign grid_want = grid_valid && piece_room && credit >= CreditW'(grid_beats);
  assign fetch_want = fetch_active_q && !track_full;
  assign pick_fetch = fetch_want && (!grid_want || !last_fetch_q);
  assign fetch_take = ar_free && pick_fetch;
  assign grid_take = ar_free && grid_want && !pick_fetch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
      arid <= '0;
      araddr <= '0;
      arlen <= '0;
      last_fetch_q <= 1'b0;
    end else if (fetch_take) begin
      arvalid <= 1'b1;
      arid <= ReadIdHost;
      araddr <= fetch_addr_q;
      arlen <= AxiLenW'(fetch_beats - FetchBeatsW'(1));
      last_fetch_q <= 1'b1;
    end else if (grid_take) begin
      arvalid <= 1'b1;
      arid <= ReadIdGrid;
      araddr <= grid_addr;
      arlen <= AxiLenW'(grid_beats - 6'd1);
      last_fetch_q <= 1'b0;
    end else if (arready) begin
      arvalid <= 1'b0;
    end
  end

  assign arsize  = 3'(AxiSize);
  assign arburst = 2'b01;
  assign arlock  = 1'b0;
  assign arcache = 4'b0011;
  assign arprot  = 3'b000;
  assign arqos   = 4'd0;

  // every beat is taken: grid beats have room reserved, fetch beats go straight to the host
  always_ff @(posedge clk) begin
    if (!rst_n) rready_q <= 1'b0;
    else rready_q <= 1'b1;
  end

  assign rready = rready_q;

  // work held per cell_id
  logic [NumCells-1:0][FetchCountW-1:0] fetch_pieces_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_pieces_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        fetch_pieces_q[c] <= fetch_pieces_q[c]
            + FetchCountW'(fetch_take && fetch_cell_q == cell_t'(c))
            - FetchCountW'(host_end && track_head.cell_id == cell_t'(c));
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign ctl.rd_busy[c] = gen_busy[c] || buf_busy[c] || fetch_pieces_q[c] != '0 ||
        (fetch_active_q && fetch_cell_q == cell_t'(c));
  end

  logic unused_track;
  assign unused_track = ^{track_empty, rresp[0]};

endmodule
