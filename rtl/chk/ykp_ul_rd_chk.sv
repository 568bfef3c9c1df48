module ykp_ul_rd_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Beats = ReturnBeats,
    parameter int unsigned PieceDepth = 32,
    parameter int unsigned FetchDepth = 4,
    localparam int unsigned CreditW = $clog2(Beats + 1),
    localparam int unsigned FetchCountW = $clog2(FetchDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [AxiIdW-1:0] arid,
    input logic [AxiAddrW-1:0] araddr,
    input logic [AxiLenW-1:0] arlen,
    input logic arvalid,
    input logic arready,
    input logic [AxiIdW-1:0] rid,
    input logic rlast,
    input logic rvalid,
    input logic rready,

    input logic grid_take,
    input cell_t grid_cell,
    input logic [5:0] grid_beats,
    input logic [CreditW-1:0] credit,
    input logic piece_room,
    input logic fetch_take,
    input logic track_full,

    input logic dmrs_valid,
    input logic dmrs_ready,
    input beat_t dmrs_data,
    input logic [1:0] dmrs_pass,
    input logic dmrs_last,
    input cell_t dmrs_cell,
    input logic data_valid,
    input logic data_ready,
    input beat_t data_data,
    input logic [1:0] data_pass,
    input logic data_last,
    input cell_t data_cell,
    input logic rdstat_ready,
    input logic fetch_active,
    input cell_t fetch_cell,
    input logic [NumCells-1:0][FetchCountW-1:0] fetch_pieces,
    input logic [NumCells-1:0] busy,
    input logic [NumCells-1:0] abort
);

  localparam int unsigned PieceCountW = $clog2(PieceDepth + 1);
  localparam int unsigned BeatPieceCountW = CreditW + 1;

  logic r_grid;
  logic r_grid_end;
  logic [AxiAddrW:0] ar_end;

  assign r_grid = rvalid && rready && rid == ReadIdGrid;
  assign r_grid_end = r_grid && rlast;
  assign ar_end = (AxiAddrW + 1)'(araddr[11:0]) + (AxiAddrW + 1)'({arlen, 4'd0}) + (AxiAddrW + 1)'(16);

  // reset
  ap_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !arvalid && !rready);

  // address channel
  ap_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ) && $stable(
      arid
  ));

  ap_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> ar_end <= (AxiAddrW + 1)'(PageBytes));

  ap_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[3:0] == '0);

  ap_ar_grid_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arid == ReadIdGrid |-> arlen < AxiLenW'(ChunkSubcarriers));

  ap_ar_fetch_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arid == ReadIdHost |-> arlen < AxiLenW'(MaxFetchBeats));

  // a grid read is issued only with room for every beat, and a fetch only with a tracking slot
  ap_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grid_take |-> credit >= CreditW'(grid_beats));

  ap_piece_room :
  assert property (@(posedge clk) disable iff (!rst_n) grid_take |-> piece_room);

  ap_fetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> !track_full);

  ap_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(grid_take && fetch_take));

  // grid beats reserved and not yet returned never pass the buffer size
  logic [BeatPieceCountW-1:0] reserved_q;
  logic [PieceCountW-1:0] pieces_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pieces_q <= '0;
    end else begin
      pieces_q <= pieces_q + PieceCountW'(grid_take) - PieceCountW'(r_grid_end);
    end
  end

  assign reserved_q = BeatPieceCountW'(Beats) - BeatPieceCountW'(credit);

  ap_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CreditW'(Beats));

  ap_grid_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_grid |-> pieces_q != '0);

  ap_pieces_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pieces_q <= PieceCountW'(PieceDepth));

  ap_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pieces_q != '0 |-> reserved_q != '0);

  // beat streams hold until taken, unless the cell aborts
  ap_dmrs_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmrs_valid && !dmrs_ready && !abort[dmrs_cell] |=>
      dmrs_valid && $stable(
      dmrs_data
  ) && $stable(
      dmrs_last
  ) && $stable(
      dmrs_pass
  ));

  ap_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && !data_ready && !abort[data_cell] |=>
      data_valid && $stable(
      data_data
  ) && $stable(
      data_last
  ));

  ap_dmrs_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dmrs_valid |-> dmrs_pass != 2'd0);

  ap_data_pass :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_pass == 2'd0);

  ap_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) !(dmrs_valid && data_valid));

  // abort: no grid read of the cell is chosen, and once none of its reads or fetches is open the
  // reader lets go of it within the buffer's beats plus its pipeline, counting cycles in which every
  // stream takes beats
  localparam int unsigned DrainBound = Beats + 6;
  localparam int unsigned QuietW = $clog2(DrainBound + 2);
  localparam int unsigned PiecePtrW = $clog2(PieceDepth);

  cell_t [PieceDepth-1:0] burst_cell_q;
  logic [PiecePtrW-1:0] burst_wr_q;
  logic [PiecePtrW-1:0] burst_rd_q;
  logic [NumCells-1:0][PieceCountW-1:0] open_q;
  logic [NumCells-1:0][QuietW-1:0] quiet_q;
  logic [NumCells-1:0] quiet;
  logic streams_ready;

  assign streams_ready = dmrs_ready && data_ready && rdstat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      open_q <= '0;
      quiet_q <= '0;
    end else begin
      if (grid_take) begin
        burst_cell_q[burst_wr_q] <= grid_cell;
        burst_wr_q <= burst_wr_q + PiecePtrW'(1);
      end
      if (r_grid_end) burst_rd_q <= burst_rd_q + PiecePtrW'(1);
      for (int c = 0; c < NumCells; c++) begin
        open_q[c] <= open_q[c] + PieceCountW'(grid_take && grid_cell == cell_t'(c))
            - PieceCountW'(r_grid_end && burst_cell_q[burst_rd_q] == cell_t'(c));
        if (!quiet[c]) quiet_q[c] <= '0;
        else if (streams_ready && quiet_q[c] != QuietW'(DrainBound))
          quiet_q[c] <= quiet_q[c] + QuietW'(1);
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_abort
    assign quiet[c] = abort[c] && open_q[c] == '0 && fetch_pieces[c] == '0 &&
        !(fetch_active && fetch_cell == cell_t'(c));

    ap_abort_no_read :
    assert property (@(posedge clk) disable iff (!rst_n) abort[c] |-> !(grid_take && grid_cell == cell_t'(c)));

    ap_busy_open :
    assert property (@(posedge clk) disable iff (!rst_n) open_q[c] != '0 |-> busy[c]);

    ap_abort_drained :
    assert property (@(posedge clk) disable iff (!rst_n) quiet_q[c] == QuietW'(DrainBound) |-> !busy[c]);
  end

endmodule

bind ykp_ul_rd ykp_ul_rd_chk #(
    .Beats     (Beats),
    .PieceDepth(PieceDepth),
    .FetchDepth(FetchDepth)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .arid        (arid),
    .araddr      (araddr),
    .arlen       (arlen),
    .arvalid     (arvalid),
    .arready     (arready),
    .rid         (rid),
    .rlast       (rlast),
    .rvalid      (rvalid),
    .rready      (rready),
    .grid_take   (grid_take),
    .grid_cell   (grid_cell),
    .grid_beats  (grid_beats),
    .credit      (credit),
    .piece_room  (piece_room),
    .fetch_take  (fetch_take),
    .track_full  (track_full),
    .dmrs_valid  (dmrs.valid),
    .dmrs_ready  (dmrs.ready),
    .dmrs_data   (dmrs.data),
    .dmrs_pass   (dmrs.pass),
    .dmrs_last   (dmrs.last),
    .dmrs_cell   (dmrs.cell_id),
    .data_valid  (data.valid),
    .data_ready  (data.ready),
    .data_data   (data.data),
    .data_pass   (data.pass),
    .data_last   (data.last),
    .data_cell   (data.cell_id),
    .rdstat_ready(rdstat.ready),
    .fetch_active(fetch_active_q),
    .fetch_cell  (fetch_cell_q),
    .fetch_pieces(fetch_pieces_q),
    .busy        (ctl.rd_busy),
    .abort       (ctl.abort)
);
