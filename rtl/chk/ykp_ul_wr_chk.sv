module ykp_ul_wr_chk
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AxiIdW-1:0] awid,
    input logic [AxiAddrW-1:0] awaddr,
    input logic [AxiLenW-1:0] awlen,
    input logic awvalid,
    input logic awready,
    input logic [AxiDataW-1:0] wdata,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic [AxiIdW-1:0] bid,
    input logic bvalid,
    input logic bready,

    input logic grant,
    input logic head_drop
);

  localparam int unsigned LenDepth = 8;
  localparam int unsigned LenPtrW = $clog2(LenDepth);
  localparam int unsigned LenCountW = $clog2(LenDepth + 1);
  localparam int unsigned OpenW = 6;

  logic [AxiAddrW:0] aw_end;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_end = (AxiAddrW + 1)'(awaddr[11:0]) + (AxiAddrW + 1)'({awlen, 4'd0}) + (AxiAddrW + 1)'(16);
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  // reset
  ap_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !bready);

  // handshakes
  ap_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awid
  ));

  ap_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  ap_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> aw_end <= (AxiAddrW + 1)'(PageBytes));

  ap_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < 8'd12);

  ap_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[3:0] == '0);

  ap_grant_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant && head_drop));

  // write data follows the addresses, awlen + 1 beats with wlast on the last
  logic aw_seen_q;
  logic aw_new;
  logic [LenDepth-1:0][AxiLenW-1:0] len_q;
  logic [LenPtrW-1:0] len_wr_q;
  logic [LenPtrW-1:0] len_rd_q;
  logic [LenCountW-1:0] len_count_q;
  logic [AxiLenW-1:0] beat_q;
  logic len_pop;

  assign aw_new  = awvalid && !aw_seen_q;
  assign len_pop = w_fire && wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seen_q <= 1'b0;
      len_q <= '0;
      len_wr_q <= '0;
      len_rd_q <= '0;
      len_count_q <= '0;
      beat_q <= '0;
    end else begin
      aw_seen_q <= awvalid && !awready;
      if (aw_new) begin
        len_q[len_wr_q] <= awlen;
        len_wr_q <= len_wr_q + LenPtrW'(1);
      end
      if (len_pop) len_rd_q <= len_rd_q + LenPtrW'(1);
      len_count_q <= len_count_q + LenCountW'(aw_new) - LenCountW'(len_pop);
      if (w_fire) beat_q <= wlast ? '0 : beat_q + AxiLenW'(1);
    end
  end

  ap_aw_before_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && beat_q == '0 |-> len_count_q != '0 || aw_new);

  ap_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && len_count_q != '0 |-> wlast == (beat_q == len_q[len_rd_q]));

  ap_len_bound :
  assert property (@(posedge clk) disable iff (!rst_n) len_count_q < LenCountW'(LenDepth));

  // responses only for writes issued on their ID
  logic [NumCells-1:0][OpenW-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        open_q[c] <= open_q[c] + OpenW'(aw_fire && awid == AxiIdW'(c)) - OpenW'(b_fire && bid == AxiIdW'(c));
      end
    end
  end

  ap_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> open_q[bid] != '0);

endmodule

bind ykp_ul_wr ykp_ul_wr_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .awid     (awid),
    .awaddr   (awaddr),
    .awlen    (awlen),
    .awvalid  (awvalid),
    .awready  (awready),
    .wdata    (wdata),
    .wlast    (wlast),
    .wvalid   (wvalid),
    .wready   (wready),
    .bid      (bid),
    .bvalid   (bvalid),
    .bready   (bready),
    .grant    (grant),
    .head_drop(head_drop)
);
