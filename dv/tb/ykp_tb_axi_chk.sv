// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_axi_chk #(
    parameter int unsigned DataW = 64,
    // detector bursts: fixed lengths, aligned starts and one read per ID
    parameter bit FixedLengths = 1,
    parameter int unsigned MaxReadLen = 255,
    parameter int unsigned MaxWriteLen = 255,
    parameter int unsigned ReadAlign = 256,
    parameter int unsigned WriteAlign = 32
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 0:0] arid,
    input logic [39:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        arlock,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic [ 3:0] arqos,
    input logic        arvalid,
    input logic        arready,
    input logic [ 0:0] rid,
    input logic [DataW-1:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready,
    input logic [ 0:0] awid,
    input logic [39:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awlock,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic [ 3:0] awqos,
    input logic        awvalid,
    input logic        awready,
    input logic [DataW-1:0] wdata,
    input logic [DataW/8-1:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 0:0] bid,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready
);

  import ykp_tb_pkg::*;

  logic reset_clocked;
  initial reset_clocked = 1'b0;
  always @(posedge clk) reset_clocked <= !rst_n;

  localparam int unsigned Bytes = DataW / 8;
  localparam logic [7:0] ReadLen = 8'd17;
  localparam logic [7:0] WriteLen = 8'd3;
  localparam logic [2:0] BeatSize = 3'($clog2(Bytes));
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheAttr = 4'b0011;

  // bookkeeping
  int unsigned aw_count;
  int unsigned w_bursts;
  int unsigned w_beat;
  int unsigned reads_open[2];
  int unsigned ar_total;

  initial ar_total = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_bursts <= 0;
      w_beat <= 0;
      reads_open[0] <= 0;
      reads_open[1] <= 0;
    end else begin
      if (awvalid && awready) aw_count <= aw_count + 1;
      if (arvalid && arready) ar_total <= ar_total + 1;
      if (wvalid && wready) begin
        if (wlast) begin
          w_bursts <= w_bursts + 1;
          w_beat   <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      for (int id = 0; id < 2; id++) begin
        logic opened;
        logic closed;
        opened = arvalid && arready && arid == id[0];
        closed = rvalid && rready && rlast && rid == id[0];
        if (opened && !closed) reads_open[id] <= reads_open[id] + 1;
        else if (!opened && closed) reads_open[id] <= reads_open[id] - 1;
      end
    end
  end

  // outputs quiet from the second cycle of reset, once the reset has been clocked in
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |->
                   !arvalid && !awvalid && !wvalid && !rready && !bready)
  else check_fail("AXI valid or ready output high in reset");

  // valid held until ready, payload stable
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else check_fail("AR: valid dropped or payload changed before ready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else check_fail("AW: valid dropped or payload changed before ready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else check_fail("W: valid dropped or payload changed before ready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else check_fail("R: memory model dropped valid or changed payload");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else check_fail("B: memory model dropped valid or changed payload");

  // burst attributes
  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> (FixedLengths ? arlen == ReadLen : int'(arlen) <= MaxReadLen) &&
                   arsize == BeatSize && arburst == BurstIncr &&
                   !arlock && arcache == CacheAttr && arprot == 3'b000 && arqos == 4'd0)
  else
    check_fail($sformatf(
               "AR attributes: len %0d size %0d burst %0d lock %0d cache %0h prot %0h qos %0h",
               arlen,
               arsize,
               arburst,
               arlock,
               arcache,
               arprot,
               arqos
               ));

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> (FixedLengths ? awlen == WriteLen : int'(awlen) <= MaxWriteLen) &&
                   awsize == BeatSize && awburst == BurstIncr &&
                   !awlock && awcache == CacheAttr && awprot == 3'b000 && awqos == 4'd0)
  else
    check_fail($sformatf(
               "AW attributes: len %0d size %0d burst %0d lock %0d cache %0h prot %0h qos %0h",
               awlen,
               awsize,
               awburst,
               awlock,
               awcache,
               awprot,
               awqos
               ));

  // no burst crosses 4 KB
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   arvalid |-> araddr % ReadAlign == 0 &&
                   ({1'b0, araddr[11:0]} + 13'(Bytes * (int'(arlen) + 1))) <= 13'h1000)
  else check_fail($sformatf("AR address 0x%0h not aligned or crosses 4 KB", araddr));

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   awvalid |-> awaddr % WriteAlign == 0 &&
                   ({1'b0, awaddr[11:0]} + 13'(Bytes * (int'(awlen) + 1))) <= 13'h1000)
  else check_fail($sformatf("AW address 0x%0h not aligned or crosses 4 KB", awaddr));

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else check_fail($sformatf("W strobes 0x%0h", wstrb));

  // wlast exactly on the last beat of the burst's awlen
  int unsigned aw_lengths[$];
  int unsigned w_ahead;
  int unsigned w_expected;
  int unsigned read_lengths[2][$];
  int unsigned r_beat[2];

  always @(posedge clk) begin
    if (!rst_n || FixedLengths) begin
      aw_lengths.delete();
      w_ahead = 0;
      read_lengths[0].delete();
      read_lengths[1].delete();
      r_beat[0] = 0;
      r_beat[1] = 0;
    end else begin
      if (wvalid) begin
        // the burst's address is queued, or on the bus in this cycle
        if (aw_lengths.size() != 0) w_expected = aw_lengths[0];
        else if (awvalid) w_expected = int'(awlen);
        else w_expected = 256;
        if (w_expected == 256) begin
          check_fail("W: data beat with no write address");
        end else if (wlast != (w_beat == w_expected)) begin
          check_fail($sformatf("W: wlast %0d on beat %0d of awlen %0d", wlast, w_beat, w_expected));
        end else if (w_beat > w_expected) begin
          check_fail($sformatf("W: beat %0d beyond awlen %0d", w_beat, w_expected));
        end
      end
      // a burst's data may end while its address still waits for awready; that address is then
      // not queued when it is taken
      if (awvalid && awready) begin
        if (w_ahead != 0) w_ahead--;
        else aw_lengths.push_back(int'(awlen));
      end
      if (wvalid && wready && wlast) begin
        if (aw_lengths.size() != 0) void'(aw_lengths.pop_front());
        else w_ahead++;
      end
      if (rvalid && rready) begin
        if (read_lengths[rid].size() == 0) begin
          check_fail($sformatf("R: beat of ID %0d with no read outstanding", rid));
        end else begin
          if (rlast != (r_beat[rid] == read_lengths[rid][0]))
            check_fail($sformatf(
                       "R: rlast %0d on beat %0d of arlen %0d, ID %0d",
                       rlast,
                       r_beat[rid],
                       read_lengths[rid][0],
                       rid
                       ));
          if (rlast) begin
            void'(read_lengths[rid].pop_front());
            r_beat[rid] = 0;
          end else begin
            r_beat[rid]++;
          end
        end
      end
      if (arvalid && arready) read_lengths[arid].push_back(int'(arlen));
    end
  end

  if (FixedLengths) begin : g_fixed
    // wlast exactly on the fourth beat
    a_w_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wvalid |-> wlast == (w_beat == int'(WriteLen)))
    else check_fail($sformatf("W: wlast %0d on beat %0d", wlast, w_beat));
  end

  // the address of a burst is never later than its first data beat
  a_aw_before_w :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wvalid && w_beat == 0 && aw_count <= w_bursts |-> awvalid)
  else check_fail("W: first data beat before its write address");

  // one descriptor read outstanding per cell
  if (FixedLengths) begin : g_one_read
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> reads_open[arid] == 0)
    else check_fail($sformatf("AR: cell %0d issued a read with one outstanding", arid));
  end

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open[rid] != 0)
  else check_fail("R: data with no read outstanding");

endmodule
