module ykp_ul_rd_credit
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

  localparam int unsigned Beats = 32;
  localparam int unsigned PieceDepth = 4;
  localparam int unsigned FetchDepth = 2;
  localparam int unsigned CreditW = $clog2(Beats + 1);
  localparam int unsigned HeldW = CreditW + 2;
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

  // items of one or two resource blocks placed anywhere in a page, so that reads split at 4 KB
  always_comb begin
    item.valid = item_valid;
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
    assume (item_num_rb == RbW'(1) || item_num_rb == RbW'(2));
    assume (fetch_beats != '0 && fetch_beats <= FetchBeatsW'(MaxFetchBeats));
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

  // beats reserved by grid reads and not yet gone from the reader, counted from the ports and
  // the two discard points
  logic [HeldW-1:0] reserved_q;
  logic [HeldW-1:0] arrived_q;
  logic grid_load;
  logic [HeldW-1:0] left;

  assign grid_load = u_rd.grid_take;
  assign left = HeldW'(u_rd.u_buf.out_leave) + HeldW'(u_rd.u_buf.take_beat && u_rd.u_buf.discard);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      arrived_q  <= '0;
    end else begin
      reserved_q <= reserved_q + (grid_load ? HeldW'(u_rd.grid_beats) : '0) - left;
      arrived_q  <= arrived_q + HeldW'(r_take && rid == ReadIdGrid) - left;
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (grid_load) begin
        ap_room : assert (reserved_q + HeldW'(u_rd.grid_beats) <= HeldW'(Beats));
      end
      ap_reserved : assert (reserved_q <= HeldW'(Beats));
      ap_held : assert (arrived_q <= reserved_q);
      ap_credit : assert (HeldW'(u_rd.u_buf.credit_q) + reserved_q == HeldW'(Beats));
      if (arvalid) begin
        ap_page : assert (13'(araddr[11:0]) + 13'({arlen, 4'd0}) + 13'd16 <= 13'(PageBytes));
      end
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_full : cover (reserved_q == HeldW'(Beats));
      cp_split :
      cover (ar_take && arid == ReadIdGrid && araddr[11:4] + arlen == 8'hff && arlen < 8'd11);
      cp_discard : cover (u_rd.u_buf.take_beat && u_rd.u_buf.discard);
    end
  end

  logic unused;
  assign unused = ^{arsize, arburst, arlock, arcache, arprot, arqos, dmrs.valid, dmrs.data, dmrs.pass,
                    dmrs.last, dmrs.cell_id, data.valid, data.data, data.pass, data.last, data.cell_id,
                    rdstat.valid, rdstat.cell_id, rdstat.error, fetch.req_ready, fetch.rsp_valid,
                    fetch.rsp_data, fetch.rsp_error, fetch.rsp_last, fetch.rsp_cell, ctl.rd_busy,
                    item.rd_ready};

endmodule
