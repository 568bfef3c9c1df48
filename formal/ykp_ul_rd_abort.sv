module ykp_ul_rd_abort
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic item_valid,
    input cell_t item_cell,
    input logic item_ext_cp,
    input logic item_shortened,
    input logic item_slot,
    input logic [RbW-1:0] item_num_rb,
    input logic [7:0] item_grid_page,
    input logic [7:0] item_grid_offset,
    input logic fetch_valid,
    input logic [7:0] fetch_offset,
    input logic [FetchBeatsW-1:0] fetch_beats,
    input logic arready,
    input logic rvalid,
    input logic [0:0] rid,
    input logic [1:0] rresp,
    input logic [AxiDataW-1:0] rdata,
    input logic dmrs_ready,
    input logic data_ready,
    input logic rdstat_ready,
    input logic [NumCells-1:0] abort
);

  localparam int unsigned Beats = 12;
  localparam int unsigned PieceDepth = 4;
  localparam int unsigned FetchDepth = 2;
  localparam int unsigned Open = 8;
  localparam int unsigned OpenPtrW = $clog2(Open);

  ykp_ul_fetch_if fetch ();
  ykp_ul_item_if item ();
  ykp_ul_beat_if dmrs ();
  ykp_ul_beat_if data ();
  ykp_ul_rdstat_if rdstat ();
  ykp_ul_ctl_if ctl ();

  logic [0:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic rlast;
  logic rready;

  ykp_ul_rd #(
      .Beats     (Beats),
      .PieceDepth(PieceDepth),
      .FetchDepth(FetchDepth)
  ) u_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arlock (arlock),
      .arcache(arcache),
      .arprot (arprot),
      .arqos  (arqos),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready),
      .fetch  (fetch.rd),
      .item   (item.rd),
      .dmrs   (dmrs.src),
      .data   (data.src),
      .rdstat (rdstat.rd),
      .ctl    (ctl.rd)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // items of one resource block placed anywhere in a page, so that reads split at 4 KB
  always_comb begin
    item.valid = item_valid;
    item.fire = item_valid && item.rd_ready;
    item.item = '0;
    item.item.cell_id = item_cell;
    item.item.ext_cp = item_ext_cp;
    item.item.shortened = item_shortened;
    item.item.slot = item_slot;
    item.item.num_rb = item_num_rb;
    item.item.grid_addr = addr_t'({item_grid_page, item_grid_offset, 4'd0});
    item.item.stride = StrideW'(MinStride);
    item.ref_ready = 1'b1;
    item.chest_ready = 1'b1;
    item.mmse_ready = 1'b1;
    item.eq_ready = 1'b1;
    item.wr_ready = 1'b1;
    fetch.req_valid = fetch_valid;
    fetch.req_addr = addr_t'({fetch_offset, 4'd0});
    fetch.req_beats = fetch_beats;
    fetch.req_cell = item_cell;
    dmrs.ready = dmrs_ready;
    data.ready = data_ready;
    rdstat.ready = rdstat_ready;
    ctl.abort = abort;
    assume (item_num_rb == RbW'(1));
    assume (fetch_beats != '0 && fetch_beats <= FetchBeatsW'(MaxFetchBeats));
  end

  // An abort stays up until the reader lets go of the cell, and no new item of the cell fires during
  // it. Every stream takes every beat, and host fetches and beat data are left out to keep the solver
  // within the depth. The drain bound after an abort is asserted in the reader's checker in simulation
  // only, because the solver did not finish the first step at which this harness can reach it.
  logic [NumCells-1:0] abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= '0;
    else abort_q <= abort;
  end

  always_comb begin
    assume (dmrs_ready && data_ready && rdstat_ready);
    assume (rdata == '0 && !fetch_valid);
    for (int c = 0; c < NumCells; c++) begin
      if (abort_q[c] && ctl.rd_busy[c]) assume (abort[c]);
      if (abort[c] && item_cell == cell_t'(c)) assume (!item_valid && !fetch_valid);
    end
  end

  // memory: bursts answered in order per ID with rlast on their last beat
  logic [1:0][Open-1:0][AxiLenW-1:0] len_q;
  logic [1:0][OpenPtrW-1:0] wr_q;
  logic [1:0][OpenPtrW-1:0] rd_q;
  logic [1:0][OpenPtrW:0] count_q;
  logic [1:0][AxiLenW-1:0] beat_q;
  logic ar_take;
  logic r_take;

  assign ar_take = arvalid && arready;
  assign r_take  = rvalid && rready;
  assign rlast   = beat_q[rid] == len_q[rid][rd_q[rid]];

  always_comb begin
    if (rvalid) assume (count_q[rid] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      beat_q <= '0;
    end else begin
      for (int i = 0; i < 2; i++) begin
        logic push;
        logic pop;
        push = ar_take && arid == 1'(i);
        pop  = r_take && rid == 1'(i) && rlast;
        if (push) begin
          len_q[i][wr_q[i]] <= arlen;
          wr_q[i] <= wr_q[i] + OpenPtrW'(1);
        end
        if (pop) rd_q[i] <= rd_q[i] + OpenPtrW'(1);
        if (r_take && rid == 1'(i)) beat_q[i] <= pop ? '0 : beat_q[i] + AxiLenW'(1);
        count_q[i] <= count_q[i] + (OpenPtrW + 1)'(push) - (OpenPtrW + 1)'(pop);
      end
    end
  end

  // grid bursts of each cell from the reader's choice to their last beat, in order on one ID
  localparam int unsigned Bursts = 8;
  localparam int unsigned BurstPtrW = $clog2(Bursts);

  logic [Bursts-1:0][0:0] burst_cell_q;
  logic [BurstPtrW-1:0] burst_wr_q;
  logic [BurstPtrW-1:0] burst_rd_q;
  logic [NumCells-1:0][BurstPtrW:0] open_q;
  logic grid_end;
  logic host_end;

  assign grid_end = r_take && rid == ReadIdGrid && rlast;
  assign host_end = r_take && rid == ReadIdHost && rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      open_q <= '0;
    end else begin
      if (u_rd.grid_take) begin
        burst_cell_q[burst_wr_q] <= u_rd.grid_cell;
        burst_wr_q <= burst_wr_q + BurstPtrW'(1);
      end
      if (grid_end) burst_rd_q <= burst_rd_q + BurstPtrW'(1);
      for (int c = 0; c < NumCells; c++) begin
        open_q[c] <= open_q[c] + (BurstPtrW + 1)'(u_rd.grid_take && u_rd.grid_cell == cell_t'(c))
            - (BurstPtrW + 1)'(grid_end && burst_cell_q[burst_rd_q] == 1'(c));
      end
    end
  end

  // cells that had a returned beat thrown away in the buffer
  logic [NumCells-1:0] discarded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discarded_q <= '0;
    end else begin
      if (u_rd.u_buf.take_beat && u_rd.u_buf.discard) discarded_q[u_rd.u_buf.head.cell_id] <= 1'b1;
    end
  end

  // properties
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        if (abort[c]) begin
          ap_no_read : assert (!(u_rd.grid_take && u_rd.grid_cell == cell_t'(c)));
        end
        cp_let_go : cover (discarded_q[c] && abort_q[c] && $past(ctl.rd_busy[c]) && !ctl.rd_busy[c]);
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_abort_open : cover (abort[0] && open_q[0] != '0 && open_q[1] != '0);
    end
  end

  logic unused;
  assign unused = ^{arsize, arburst, arlock, arcache, arprot, arqos, dmrs.valid, dmrs.data, dmrs.pass,
                    dmrs.last, dmrs.cell_id, data.valid, data.data, data.pass, data.last, data.cell_id,
                    rdstat.valid, rdstat.cell_id, rdstat.error, fetch.req_ready, fetch.rsp_valid,
                    fetch.rsp_data, fetch.rsp_error, fetch.rsp_last, fetch.rsp_cell, host_end,
                    item.wr_ready};

endmodule
