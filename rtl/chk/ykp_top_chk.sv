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

    input logic [NumCells-1:0] aborting,

    input half_state_e [NumCells-1:0][NumHalves-1:0] half_state,
    input logic                                      fe_done,
    input cell_t                                     fe_done_cell,
    input half_t                                     fe_done_half,
    input logic                                      fft_done,
    input cell_t                                     fft_done_cell,
    input half_t                                     fft_done_half,
    input logic        [NumCells-1:0]                job_valid,
    input logic        [NumCells-1:0]                job_ready,
    input slot_t       [NumCells-1:0]                job_slot,
    input half_t       [NumCells-1:0]                job_half,
    input logic        [NumCells-1:0]                job_rep,
    input logic                                      record_valid,
    input logic                                      record_ready,
    input cell_t                                     record_cell,
    input slot_t                                     record_slot,
    input half_t                                     record_half,
    input logic                                      record_rep
);

  localparam int unsigned AbortBound = 6144;
  localparam int unsigned SinceW = $clog2(AbortBound) + 1;
  localparam int unsigned OpenW = 4;
  localparam logic [ApbAddrW-1:0] CtrlAddr0 = ApbAddrW'('h100);
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam int unsigned JobW = SlotW + HalfW + 1;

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

    // abort done within the bound of the later of the abort write and the last response, which
    // covers a transform of the cell still running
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

  // forward transform jobs: every half in TRANSFORM has its job waiting in the front end, queued or
  // running, and a half with a job in the transform stays in TRANSFORM until its spectra are stored
  // or the job is dropped. Jobs complete in the order they were accepted, except the queued jobs of
  // an aborting cell, which may leave ahead of the one running. Results reach the scheduler in the
  // order of completion.
  for (genvar c = 0; c < NumCells; c++) begin : g_job
    logic accept;
    logic complete;
    logic report;
    logic [OrderW:0] accepted_q;
    logic [NumHalves-1:0] open_q;
    logic [NumHalves-1:0][OrderW:0] stamp_q;
    logic [NumHalves-1:0][JobW-1:0] job_q;
    half_t [OrderDepth-1:0] order_q;
    logic [OrderW:0] completed_q;
    logic [OrderW:0] reported_q;
    logic older_open;
    half_t oldest_unreported;

    assign accept = job_valid[c] && job_ready[c];
    assign complete = fft_done && fft_done_cell == cell_t'(c);
    assign report = record_valid && record_ready && record_cell == cell_t'(c);
    assign oldest_unreported = order_q[reported_q[OrderW-1:0]];

    always_comb begin
      older_open = 1'b0;
      for (int h = 0; h < NumHalves; h++) begin
        if (open_q[h] && half_t'(h) != fft_done_half
            && stamp_q[fft_done_half] - stamp_q[h] < (OrderW + 1)'(OrderDepth)
            && stamp_q[fft_done_half] != stamp_q[h]) begin
          older_open = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accepted_q  <= '0;
        open_q      <= '0;
        completed_q <= '0;
        reported_q  <= '0;
      end else begin
        accepted_q  <= accepted_q + (OrderW + 1)'(accept);
        completed_q <= completed_q + (OrderW + 1)'(complete);
        reported_q  <= reported_q + (OrderW + 1)'(report);
        for (int h = 0; h < NumHalves; h++) begin
          if (accept && job_half[c] == half_t'(h)) open_q[h] <= 1'b1;
          else if (complete && fft_done_half == half_t'(h)) open_q[h] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (accept) begin
        stamp_q[job_half[c]] <= accepted_q;
        job_q[job_half[c]] <= {job_slot[c], job_half[c], job_rep[c]};
      end
      if (complete) order_q[completed_q[OrderW-1:0]] <= fft_done_half;
    end

    a_one_job_per_half :
    assert property (accept |-> !open_q[job_half[c]]);

    a_order_depth :
    assert property (completed_q - reported_q < (OrderW + 1)'(OrderDepth));

    a_job_complete :
    assert property (complete |-> open_q[fft_done_half]);

    a_job_order :
    assert property (complete && !aborting[c] |-> !older_open);

    a_report_order :
    assert property (report |-> completed_q != reported_q
        && job_q[oldest_unreported] == {record_slot, record_half, record_rep});

    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      logic captured;
      logic taken;
      logic signed [1:0] owed_q;

      assign captured = fe_done && fe_done_cell == cell_t'(c) && fe_done_half == half_t'(h);
      assign taken = accept && job_half[c] == half_t'(h);

      // a capture's job waits in the front end from its done request until the transform takes
      // it; the transform may take it in the cycle of the request, a cycle before the grant
      always_ff @(posedge clk) begin
        if (!rst_n) owed_q <= '0;
        else owed_q <= owed_q + 2'(captured) - 2'(taken);
      end

      a_job_of_capture :
      assert property (taken |-> owed_q > 0 || captured || half_state[c][h] == HalfCapture);

      a_one_job :
      assert property (owed_q >= 0 || half_state[c][h] == HalfCapture);

      a_transform_job :
      assert property (half_state[c][h] == HalfTransform |-> owed_q > 0 || open_q[h]);

      a_job_holds_half :
      assert property (open_q[h] |-> half_state[c][h] inside {HalfCapture, HalfTransform});
    end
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
    .aborting(arm.cell_abort),
    .half_state(half.state),
    .fe_done(half.fe_done),
    .fe_done_cell(half.fe_done_cell),
    .fe_done_half(half.fe_done_half),
    .fft_done(half.fft_done),
    .fft_done_cell(half.fft_done_cell),
    .fft_done_half(half.fft_done_half),
    .job_valid(fft_job.valid),
    .job_ready(fft_job.ready),
    .job_slot({fft_job.job[1].slot, fft_job.job[0].slot}),
    .job_half({fft_job.job[1].half, fft_job.job[0].half}),
    .job_rep({fft_job.job[1].rep, fft_job.job[0].rep}),
    .record_valid(fft_done.valid),
    .record_ready(fft_done.ready),
    .record_cell(fft_done.done.cell_id),
    .record_slot(fft_done.done.slot),
    .record_half(fft_done.done.half),
    .record_rep(fft_done.done.rep)
);
