module ykp_ul_ref_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned FillW = 5,
    parameter int unsigned FlightW = 3
) (
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.refgen item,
    ykp_ul_ref_if.refgen refseq,
    ykp_ul_ctl_if.refgen ctl,
    input logic [FillW-1:0] fifo_count,
    input logic [FlightW-1:0] in_flight
);

  localparam int unsigned BusyBound = 24;

  // cycles each cell's abort has been held
  logic [NumCells-1:0][5:0] abort_cycles_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (!rst_n || !ctl.abort[c]) abort_cycles_q[c] <= '0;
      else if (abort_cycles_q[c] != '1) abort_cycles_q[c] <= abort_cycles_q[c] + 1'b1;
    end
  end

  // handshakes
  assert property (@(posedge clk) !rst_n |-> !item.ref_ready)
  else $error("item taken during reset");

  assert property (@(posedge clk) !rst_n |=> !refseq.valid)
  else $error("reference value presented right after reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      refseq.valid && !refseq.ready |=> ctl.abort[$past(
      refseq.cell_id
  )] || (refseq.valid && $stable(
      refseq.value
  ) && $stable(
      refseq.last
  ) && $stable(
      refseq.cell_id
  )))
  else $error("reference value dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) refseq.valid |-> !ctl.abort[refseq.cell_id])
  else $error("value of an aborting cell presented");

  // the fifo always has room for the values in the pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
      (FillW + 1)'(fifo_count) + (FillW + 1)'(in_flight) <= (FillW + 1)'(FifoDepth))
  else $error("reference fifo overcommitted");

  // abort
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_cycles_q[c] >= 6'(BusyBound) |-> !ctl.ref_busy[c])
    else $error("cell %0d still busy %0d cycles into its abort", c, BusyBound);
  end

endmodule

bind ykp_ul_ref ykp_ul_ref_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .item(item),
    .refseq(refseq),
    .ctl(ctl),
    .fifo_count(fifo_count_q),
    .in_flight(in_flight)
);
