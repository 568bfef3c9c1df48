module ykp_top_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pwrite,
    input logic [ApbAddrW-1:0] apb_paddr,
    input logic [         1:0] apb_pwdata,
    input logic                apb_pstrb,

    input logic       axi_arvalid,
    input logic       axi_arready,
    input logic [0:0] axi_arid,
    input logic       axi_rvalid,
    input logic       axi_rready,
    input logic [0:0] axi_rid,
    input logic       axi_rlast,
    input logic       axi_awvalid,
    input logic       axi_awready,
    input logic [0:0] axi_awid,
    input logic       axi_bvalid,
    input logic       axi_bready,
    input logic [0:0] axi_bid,

    input logic [NumCells-1:0] aborting
);

  localparam int unsigned AbortBound = 4096;
  localparam int unsigned SinceW = $clog2(AbortBound) + 1;
  localparam int unsigned OpenW = 4;
  localparam logic [ApbAddrW-1:0] CtrlAddr0 = ApbAddrW'('h100);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic ar_wait_q;
  logic aw_wait_q;
  logic ctrl_access;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= axi_arvalid && !axi_arready;
      aw_wait_q <= axi_awvalid && !axi_awready;
    end
  end

  assign ctrl_access = apb_psel && apb_penable && apb_pwrite && apb_pstrb;

  // abort of each cell against its traffic on the memory side
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic abort_write;
    logic enable_write;
    logic response;
    logic ar_new;
    logic aw_new;
    logic ar_open;
    logic aw_open;
    logic [OpenW-1:0] reads_q;
    logic [OpenW-1:0] writes_q;
    logic [SinceW-1:0] since_q;
    logic stale_q;
    logic stale_seen_q;
    logic idle_q;
    logic aborting_q;
    logic done;

    assign abort_write = ctrl_access && apb_paddr == CtrlAddr0 + ApbAddrW'(c * 'h100)
        && apb_pwdata[1] && !aborting[c];
    assign enable_write = ctrl_access && apb_paddr == CtrlAddr0 + ApbAddrW'(c * 'h100)
        && apb_pwdata == 2'b01 && !aborting[c];
    assign response = (axi_rvalid && axi_rready && axi_rid == 1'(c))
        || (axi_bvalid && axi_bready && axi_bid == 1'(c));
    assign ar_new = axi_arvalid && axi_arid == 1'(c) && !ar_wait_q;
    assign aw_new = axi_awvalid && axi_awid == 1'(c) && !aw_wait_q;
    assign ar_open = reads_q != '0 || (axi_arvalid && axi_arid == 1'(c));
    assign aw_open = writes_q != '0 || (axi_awvalid && axi_awid == 1'(c));
    assign done = aborting_q && !aborting[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_q <= '0;
        writes_q <= '0;
        since_q <= '0;
        stale_q <= 1'b0;
        stale_seen_q <= 1'b0;
        idle_q <= 1'b0;
        aborting_q <= 1'b0;
      end else begin
        reads_q <= reads_q + OpenW'(axi_arvalid && axi_arready && axi_arid == 1'(c))
            - OpenW'(axi_rvalid && axi_rready && axi_rid == 1'(c) && axi_rlast);
        writes_q <= writes_q + OpenW'(axi_awvalid && axi_awready && axi_awid == 1'(c))
            - OpenW'(axi_bvalid && axi_bready && axi_bid == 1'(c));
        if (abort_write || response) since_q <= '0;
        else if (since_q != SinceW'(AbortBound)) since_q <= since_q + SinceW'(1);
        if (abort_write) stale_q <= 1'b1;
        else if (enable_write) stale_q <= 1'b0;
        stale_seen_q <= stale_q;
        if (enable_write) idle_q <= 1'b0;
        else if (done) idle_q <= 1'b1;
        aborting_q <= aborting[c];
      end
    end

    // abort done within the bound of the later of the abort write and the last response
    a_abort_bound :
    assert property (done |-> since_q < SinceW'(AbortBound));

    a_abort_progress :
    assert property (aborting[c] && since_q == SinceW'(AbortBound) |-> ar_open || aw_open);

    // no access for the old work after abort done
    a_abort_idle :
    assert property (done |-> !ar_open && !aw_open);

    a_abort_no_read :
    assert property (ar_new |-> !(stale_q && stale_seen_q));

    a_abort_no_write :
    assert property (aw_new |-> !idle_q);

    c_abort_done :
    cover property (done);
  end

endmodule

bind ykp_top ykp_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(s_apb_psel),
    .apb_penable(s_apb_penable),
    .apb_pwrite(s_apb_pwrite),
    .apb_paddr(s_apb_paddr),
    .apb_pwdata(s_apb_pwdata[1:0]),
    .apb_pstrb(s_apb_pstrb[0]),
    .axi_arvalid(m_axi_arvalid),
    .axi_arready(m_axi_arready),
    .axi_arid(m_axi_arid),
    .axi_rvalid(m_axi_rvalid),
    .axi_rready(m_axi_rready),
    .axi_rid(m_axi_rid),
    .axi_rlast(m_axi_rlast),
    .axi_awvalid(m_axi_awvalid),
    .axi_awready(m_axi_awready),
    .axi_awid(m_axi_awid),
    .axi_bvalid(m_axi_bvalid),
    .axi_bready(m_axi_bready),
    .axi_bid(m_axi_bid),
    .aborting(arm.cell_abort)
);
