module ykp_ul_rd_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Beats = ReturnBeats,
    parameter int unsigned PieceDepth = 32,
    localparam int unsigned CreditW = $clog2(Beats + 1)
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

endmodule

bind ykp_ul_rd ykp_ul_rd_chk #(
    .Beats     (Beats),
    .PieceDepth(PieceDepth)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .arid      (arid),
    .araddr    (araddr),
    .arlen     (arlen),
    .arvalid   (arvalid),
    .arready   (arready),
    .rid       (rid),
    .rlast     (rlast),
    .rvalid    (rvalid),
    .rready    (rready),
    .grid_take (grid_take),
    .grid_beats(grid_beats),
    .credit    (credit),
    .piece_room(piece_room),
    .fetch_take(fetch_take),
    .track_full(track_full),
    .dmrs_valid(dmrs.valid),
    .dmrs_ready(dmrs.ready),
    .dmrs_data (dmrs.data),
    .dmrs_pass (dmrs.pass),
    .dmrs_last (dmrs.last),
    .dmrs_cell (dmrs.cell_id),
    .data_valid(data.valid),
    .data_ready(data.ready),
    .data_data (data.data),
    .data_pass (data.pass),
    .data_last (data.last),
    .data_cell (data.cell_id),
    .abort     (ctl.abort)
);
