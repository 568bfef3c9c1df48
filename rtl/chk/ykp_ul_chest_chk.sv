module ykp_ul_chest_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned ChanSlots = 16,
    parameter int unsigned FillW = 12
) (
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.chest item,
    ykp_ul_beat_if.dst dmrs,
    ykp_ul_ref_if.chest refseq,
    ykp_ul_chan_if.chest chan,
    ykp_ul_slope_if.chest slope,
    ykp_ul_est_if.chest est,
    ykp_ul_ctl_if.chest ctl,
    input logic accept,
    input logic pass_end,
    input logic [1:0] pass_now,
    input cell_t cell_q,
    input cell_t ref_cell,
    input logic ref_last,
    input logic slope_needed,
    input logic slope_done,
    input logic item_load,
    input logic scale_needed,
    input logic scale_done,
    input logic tail_start,
    input logic [FillW-1:0] reserved
);

  localparam int unsigned BusyBound = 16;

  logic [NumCells-1:0][5:0] abort_cycles_q;
  logic open_q;
  cell_t open_cell_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (!rst_n || !ctl.abort[c]) abort_cycles_q[c] <= '0;
      else if (abort_cycles_q[c] != '1) abort_cycles_q[c] <= abort_cycles_q[c] + 1'b1;
    end
  end

  // chan beats of an item run from first to last
  always_ff @(posedge clk) begin
    // an abort of the other cell leaves the open item running, and a beat of a cell that is not
    // aborting opens its item even while the last beat seen was of the aborting cell
    if (!rst_n) open_q <= 1'b0;
    else if (chan.valid && chan.ready && !ctl.abort[chan.cell_id]) open_q <= !chan.last;
    else if (ctl.abort[open_cell_q]) open_q <= 1'b0;
    if (!rst_n) open_cell_q <= '0;
    else if (chan.valid && chan.ready) open_cell_q <= chan.cell_id;
  end

  // handshakes
  assert property (@(posedge clk) !rst_n |-> !item.chest_ready)
  else $error("item taken during reset");

  assert property (@(posedge clk) !rst_n |=> !chan.valid && !slope.valid && !est.valid)
  else $error("output presented right after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      chan.valid && !chan.ready |=> ctl.abort[$past(
      chan.cell_id
  )] || (chan.valid && $stable(
      chan.chan
  ) && $stable(
      chan.sigma
  ) && $stable(
      chan.scale
  ) && $stable(
      chan.first
  ) && $stable(
      chan.last
  )))
  else $error("chan beat dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      slope.valid && !slope.ready |=> ctl.abort[$past(
      slope.cell_id
  )] || (slope.valid && $stable(
      slope.start
  ) && $stable(
      slope.step
  )))
  else $error("slope beat dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) est.valid && !est.ready |=> ctl.abort[$past(
      est.cell_id
  )] || (est.valid && $stable(
      est.est
  )))
  else $error("est beat dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      chan.valid && chan.ready && !ctl.abort[chan.cell_id] |-> chan.first == !open_q)
  else $error("chan beats of an item out of order");

  // inputs belong to the item and pass in progress
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> dmrs.cell_id == cell_q && ref_cell == cell_q && dmrs.pass == pass_now)
  else $error("DMRS beat or reference value of another item or pass");

  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> dmrs.last == pass_end && ref_last == pass_end)
  else $error("pass length differs from the item's subcarriers");

  // pass 2 starts early, and its first value must still find the item's slope
  logic slope_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n || item_load) slope_known_q <= 1'b0;
    else if (slope_done) slope_known_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) slope_needed |-> slope_known_q)
  else $error("slope removed before the item's slope was known");

  // pass 3 starts early, and its first chan value must still find the item's scale
  logic scale_known_q;

  always_ff @(posedge clk) begin
    if (!rst_n || tail_start) scale_known_q <= 1'b0;
    else if (scale_done) scale_known_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) scale_needed |-> scale_known_q)
  else $error("chan value formed before the item's scale was known");

  // groups in the chan buffer and groups begun never exceed its slots
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= FillW'(ChanSlots))
  else $error("chan buffer overcommitted");

  // abort
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_cycles_q[c] >= 6'(BusyBound) |-> !ctl.chest_busy[c])
    else $error("cell %0d still busy %0d cycles into its abort", c, BusyBound);
  end

endmodule

bind ykp_ul_chest ykp_ul_chest_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .item(item),
    .dmrs(dmrs),
    .refseq(refseq),
    .chan(chan),
    .slope(slope),
    .est(est),
    .ctl(ctl),
    .accept(accept),
    .pass_end(pass_end),
    .pass_now(pass_now),
    .cell_q(cell_q),
    .ref_cell(ref_head.cell_id),
    .ref_last(ref_head.last),
    .slope_needed(front_valid && front_pass == 2'd2),
    .slope_done(cordic_done),
    .item_load(load),
    .scale_needed(smooth_valid && final_pass),
    .scale_done(stats_done),
    .tail_start(enter_pass2),
    .reserved(reserved)
);
