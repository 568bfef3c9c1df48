module ykp_host_abort
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,

    input logic        axi_arready,
    input logic [ 0:0] axi_rid,
    input logic [ 1:0] axi_rresp,
    input logic        axi_rlast,
    input logic        axi_rvalid,
    input logic [63:0] axi_rdata,

    input logic [NumCells-1:0] arm_ready,
    input logic [NumCells-1:0] marker,
    input subframe_t [NumCells-1:0] subframe,
    input logic [NumLanes-1:0] lane_error,
    input logic [NumCells-1:0] stream_error,
    input logic [NumCells-1:0] overrun,
    input logic [NumCells-1:0] expired,
    input logic [NumCells-1:0] fft_sat,
    input logic [NumCells-1:0] fft_owed,

    input logic  slot_free,
    input cell_t slot_cell,
    input slot_t slot_index,
    input logic  det_valid,
    input cell_t det_cell,

    input logic                              host_ready,
    input logic [NumCells-1:0]               wr_pending,
    input logic [NumCells-1:0]               record_done,
    input logic [NumCells-1:0][RingIdxW-1:0] wr_index,
    input logic [NumCells-1:0]               written,
    input logic [NumCells-1:0]               dropped,
    input logic [NumCells-1:0]               axi_error
);

  localparam int unsigned DrainBound = 16;
  localparam int unsigned SinceW = $clog2(DrainBound) + 1;
  localparam int unsigned CountW = 5;
  localparam int unsigned BeatW = $clog2(DescBeats);
  localparam logic [11:0] CtrlAddr0 = 12'h100;

  ykp_arm_if arm ();
  ykp_fe_stat_if stat ();
  ykp_fft_stat_if fft_stat ();
  ykp_slot_if slot ();
  ykp_release_if slot_release ();
  ykp_rec_if rec ();
  ykp_rpt_ctl_if rpt_ctl ();
  ykp_sched_ctl_if sched ();

  logic [0:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_rready;
  logic [1:0] irq;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // front end, transform, scheduler, detector and report writer are free
  always_comb begin
    arm.arm_ready = arm_ready;
    arm.marker = marker;
    arm.subframe = subframe;
    stat.lane_error = lane_error;
    stat.stream_error = stream_error;
    stat.overrun = overrun;
    sched.expired = expired;
    sched.owed = fft_owed;
    fft_stat.sat = fft_sat;
    slot.root_cell = '0;
    slot.root_slot = '0;
    slot.root_pos = '0;
    slot_release.buf_free = 1'b0;
    slot_release.buf_cell = '0;
    slot_release.buf_index = 1'b0;
    slot_release.slot_free = slot_free;
    slot_release.slot_cell = slot_cell;
    slot_release.slot_index = slot_index;
    rec.host_ready = host_ready;
    rpt_ctl.wr_pending = wr_pending;
    rpt_ctl.wr_index = wr_index;
    rpt_ctl.written = written;
    rpt_ctl.dropped = dropped;
    rpt_ctl.axi_error = axi_error;
  end

  ykp_host u_host (
      .clk         (clk),
      .rst_n       (rst_n),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_pprot   (3'b000),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arlock  (axi_arlock),
      .axi_arcache (axi_arcache),
      .axi_arprot  (axi_arprot),
      .axi_arqos   (axi_arqos),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .irq         (irq),
      .arm         (arm.host),
      .stat        (stat.host),
      .fft_stat    (fft_stat.host),
      .slot        (slot.host),
      .slot_release(slot_release.host),
      .rec         (rec.host),
      .rpt         (rpt_ctl.host),
      .sched       (sched.host)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // apb: an access phase follows every setup phase with the same transfer
  logic setup_q;
  logic [11:0] paddr_q;
  logic pwrite_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;

  always_ff @(posedge clk) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= apb_psel && !apb_penable;
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pwdata_q <= apb_pwdata;
    pstrb_q  <= apb_pstrb;
  end

  always_comb begin
    if (apb_penable) assume (apb_psel);
    assume ((apb_psel && apb_penable) == setup_q);
    if (setup_q) begin
      assume (apb_paddr == paddr_q && apb_pwrite == pwrite_q && apb_pwdata == pwdata_q
              && apb_pstrb == pstrb_q);
    end
  end

  // handshakes on the memory side
  logic ar_take;
  logic r_take;

  assign ar_take = axi_arvalid && axi_arready;
  assign r_take  = axi_rvalid && axi_rready;

  // the memory answers only reads that were asked, in bursts of DescBeats beats, and holds each
  // beat; the report writer shows a record as pending from the cycle after it takes it until it
  // is answered or dropped
  logic [NumCells-1:0][CountW-1:0] reads_q;
  logic [NumCells-1:0][CountW-1:0] records_q;
  logic [NumCells-1:0][BeatW-1:0] read_beat_q;
  logic r_hold_q;
  logic [0:0] rid_q;
  logic rlast_q;

  always_ff @(posedge clk) begin
    r_hold_q <= rst_n && axi_rvalid && !axi_rready;
    rid_q    <= axi_rid;
    rlast_q  <= axi_rlast;
  end

  always_comb begin
    if (axi_rvalid) begin
      assume (reads_q[axi_rid] != '0);
      assume (axi_rlast == (read_beat_q[axi_rid] == BeatW'(DescBeats - 1)));
    end
    if (r_hold_q) assume (axi_rvalid && axi_rid == rid_q && axi_rlast == rlast_q);
    for (int c = 0; c < NumCells; c++) begin
      if (record_done[c]) assume (records_q[c] != '0);
      assume (wr_pending[c] == (records_q[c] != '0));
    end
  end

  // slots handed to the front end, returned by the detector the cycle after a summary
  logic [NumCells-1:0][NumSlots-1:0] pipe_q;
  logic [NumCells-1:0] pushed_q;
  logic [NumCells-1:0] owed_q;
  logic [NumCells-1:0] arm_take;

  for (genvar c = 0; c < NumCells; c++) begin : g_arm
    assign arm_take[c] = arm.arm_valid[c] && arm_ready[c]
        && !(marker[c] ? arm.late_marker[c] : arm.late_plain[c]);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      pushed_q[c] <= rst_n && det_valid && det_cell == cell_t'(c);
    end
  end

  // detector records and newly owed transforms belong to occasions that still hold a slot
  always_comb begin
    if (slot_free) assume (pipe_q[slot_cell][slot_index] && pushed_q[slot_cell]);
    if (det_valid) assume (pipe_q[det_cell] != '0);
    for (int c = 0; c < NumCells; c++) begin
      if (fft_owed[c] && !owed_q[c]) assume (pipe_q[c] != '0);
    end
  end

  // per-cell accounting of the harness
  logic [NumCells-1:0][SinceW-1:0] since_q;
  logic [NumCells-1:0] stale_q;
  logic [NumCells-1:0] stale_seen_q;
  logic [NumCells-1:0] idle_q;
  logic [NumCells-1:0] aborting_q;
  logic ar_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait_q <= 1'b0;
    end else begin
      ar_wait_q <= axi_arvalid && !axi_arready;
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic ctrl_write;
    logic abort_write;
    logic enable_write;
    logic response;
    logic accepted;
    logic aborting;
    logic done;
    logic ar_new;
    logic reads_owed;
    logic record_offered;
    logic record_taken;
    logic waiting;
    logic owed_fell;

    assign ctrl_write = apb_psel && apb_penable && apb_pwrite && apb_paddr == CtrlAddr0 + 12'(c * 'h100)
        && apb_pstrb[0];
    assign aborting = u_host.aborting[c];
    assign abort_write = ctrl_write && apb_pwdata[1] && !aborting;
    assign enable_write = ctrl_write && apb_pwdata[0] && !apb_pwdata[1] && !aborting;
    assign response = (r_take && axi_rid == c[0]) || record_done[c];
    assign accepted = (det_valid && det_cell == cell_t'(c))
        || (rec.host_valid && rec.host_ready && rec.host_cell == cell_t'(c));
    assign done = aborting_q[c] && !aborting;
    assign ar_new = axi_arvalid && axi_arid == c[0] && !ar_wait_q;
    assign reads_owed = reads_q[c] != '0 || (axi_arvalid && axi_arid == c[0]);
    assign record_offered = u_host.cell_rec_valid[c];
    assign record_taken = u_host.cell_rec_valid[c] && u_host.cell_rec_ack[c];
    assign waiting = reads_owed || wr_pending[c] || pipe_q[c] != '0 || record_offered
        || fft_owed[c] || owed_q[c];
    assign owed_fell = owed_q[c] && !fft_owed[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_q[c] <= '0;
        read_beat_q[c] <= '0;
        pipe_q[c] <= '0;
        records_q[c] <= '0;
        since_q[c] <= '0;
        stale_q[c] <= 1'b0;
        stale_seen_q[c] <= 1'b0;
        idle_q[c] <= 1'b0;
        aborting_q[c] <= 1'b0;
        owed_q[c] <= 1'b0;
      end else begin
        reads_q[c] <= reads_q[c] + CountW'(ar_take && axi_arid == c[0])
            - CountW'(r_take && axi_rid == c[0] && axi_rlast);
        if (r_take && axi_rid == c[0]) begin
          read_beat_q[c] <= axi_rlast ? '0 : read_beat_q[c] + BeatW'(1);
        end
        for (int s = 0; s < NumSlots; s++) begin
          if (arm_take[c] && arm.arm_slot[c] == slot_t'(s)) pipe_q[c][s] <= 1'b1;
          else if (slot_free && slot_cell == cell_t'(c) && slot_index == slot_t'(s)) begin
            pipe_q[c][s] <= 1'b0;
          end
        end
        records_q[c] <= records_q[c] + CountW'(accepted) - CountW'(record_done[c]);
        if (abort_write || response || record_taken || owed_fell
            || (slot_free && slot_cell == cell_t'(c))) begin
          since_q[c] <= '0;
        end else if (since_q[c] != SinceW'(DrainBound)) begin
          since_q[c] <= since_q[c] + SinceW'(1);
        end
        if (abort_write) stale_q[c] <= 1'b1;
        else if (enable_write) stale_q[c] <= 1'b0;
        stale_seen_q[c] <= stale_q[c];
        if (enable_write) idle_q[c] <= 1'b0;
        else if (done) idle_q[c] <= 1'b1;
        aborting_q[c] <= aborting;
        owed_q[c] <= fft_owed[c];
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        // abort done within DrainBound cycles of the later of the abort write, the last read
        // beat or record answer, the last slot release, error record taken or owed transform
        ap_done_bound : assert (!done || since_q[c] < SinceW'(DrainBound));
        ap_not_stuck : assert (!aborting || since_q[c] < SinceW'(DrainBound) || waiting);
        // nothing of the old work is left at abort done
        ap_done_clean :
        assert (!done || !waiting && records_q[c] == '0 && u_host.slots_used[c] == '0);
        // a fetch taken in the cycle of the abort write reaches the bus a cycle later; none
        // starts after that until the cell is enabled again
        ap_no_stale_read : assert (!(ar_new && stale_q[c] && stale_seen_q[c]));
        ap_no_stale_record : assert (!(accepted && idle_q[c]));
        ap_one_read : assert (reads_q[c] <= CountW'(1));
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        cp_done : cover (done);
        cp_abort_reading : cover (aborting && reads_q[c] != '0);
        cp_abort_armed : cover (aborting && pipe_q[c] != '0 && records_q[c] != '0);
      end
    end
  end

endmodule
