module ykp_host
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    output logic [ 0:0] axi_arid,
    output logic [39:0] axi_araddr,
    output logic [ 7:0] axi_arlen,
    output logic [ 2:0] axi_arsize,
    output logic [ 1:0] axi_arburst,
    output logic        axi_arlock,
    output logic [ 3:0] axi_arcache,
    output logic [ 2:0] axi_arprot,
    output logic [ 3:0] axi_arqos,
    output logic        axi_arvalid,
    input  logic        axi_arready,
    input  logic [ 0:0] axi_rid,
    input  logic [63:0] axi_rdata,
    input  logic [ 1:0] axi_rresp,
    input  logic        axi_rlast,
    input  logic        axi_rvalid,
    output logic        axi_rready,

    output logic [1:0] irq,

    ykp_arm_if.host       arm,
    ykp_fe_stat_if.host   stat,
    ykp_fft_stat_if.host  fft_stat,
    ykp_slot_if.host      slot,
    ykp_release_if.host   slot_release,
    ykp_rec_if.host       rec,
    ykp_rpt_ctl_if.host   rpt,
    ykp_sched_ctl_if.host sched
);

  localparam int unsigned RootsPerBeat = AxiDataW / 16;
  localparam int unsigned RowW = $clog2(MaxRoots / RootsPerBeat);

  // register file outputs
  logic [NumCells-1:0] enable;
  logic [NumCells-1:0] aborting;
  logic [NumCells-1:0][AxiAddrW-1:8] dring_base;
  logic [NumCells-1:0][RingLog2W-1:0] dring_log2;
  logic [NumCells-1:0][RingIdxW-1:0] dring_prod;
  logic [NumCells-1:0][FactorW-1:0] thresh_a;
  logic [NumCells-1:0][ThreshBW-1:0] thresh_b;
  logic [NumCells-1:0][FactorW-1:0] sidelobe;
  logic [NumCells-1:0][FactorW-1:0] pre_thresh;
  logic [NumCells-1:0][BudgetW-1:0] budget;
  logic [NumCells-1:0][GuardW-1:0] guard;

  // cell controller outputs
  logic [NumCells-1:0][RingIdxW-1:0] dring_cons;
  logic [NumCells-1:0][SlotW:0] slots_used;
  logic [NumCells-1:0] read_error;
  logic [NumCells-1:0] desc_error;
  logic [NumCells-1:0] drained;

  // descriptor fetch
  logic [NumCells-1:0] fetch_req;
  logic [NumCells-1:0][AxiAddrW-1:0] fetch_addr;
  logic [NumCells-1:0] fetch_taken;
  logic [NumCells-1:0] beat_valid;
  logic [AxiDataW-1:0] beat_data;
  logic beat_error;
  logic beat_last;
  logic [NumCells-1:0] read_pending;

  // arming
  logic [NumCells-1:0] arm_valid;
  logic [NumCells-1:0] arm_ready;
  slot_t [NumCells-1:0] arm_slot;
  occ_cfg_t [NumCells-1:0] arm_cfg;
  logic [NumCells-1:0] arm_late_plain;
  logic [NumCells-1:0] arm_late_marker;
  logic [NumCells-1:0] marker;
  subframe_t [NumCells-1:0] subframe;

  // slot release
  logic [NumCells-1:0] slot_free;
  slot_t slot_free_index;

  // root lists
  logic [NumCells-1:0] root_we;
  slot_t [NumCells-1:0] root_wr_slot;
  logic [NumCells-1:0][RowW-1:0] root_wr_row;
  root_t [NumCells-1:0][RootsPerBeat-1:0] root_wr_data;
  root_t [NumCells-1:0] root_rd_data;
  cell_t root_cell_q;

  // error records
  logic [NumCells-1:0] cell_rec_valid;
  record_t [NumCells-1:0] cell_rec;
  logic [NumCells-1:0] cell_rec_ack;
  logic host_rec_valid;
  logic host_rec_ready;
  cell_t host_rec_cell;
  record_t host_rec;
  logic rec_lock_q;
  cell_t rec_lock_cell_q;
  cell_t rec_last_q;

  // interface glue
  assign arm_ready = arm.arm_ready;
  assign marker = arm.marker;
  assign subframe = arm.subframe;
  assign arm.arm_valid = arm_valid;
  assign arm.arm_slot = arm_slot;
  assign arm.arm_cfg = arm_cfg;
  assign arm.late_plain = arm_late_plain;
  assign arm.late_marker = arm_late_marker;
  assign arm.cell_abort = aborting;
  assign sched.cell_abort = aborting;
  assign rpt.cell_abort = aborting;

  for (genvar c = 0; c < NumCells; c++) begin : g_release
    assign slot_free[c] = slot_release.slot_free && slot_release.slot_cell == cell_t'(c);
  end
  assign slot_free_index = slot_release.slot_index;

  // registers
  ykp_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .lane_error   (stat.lane_error),
      .stream_error (stat.stream_error),
      .overrun      (stat.overrun),
      .rpt_written  (rpt.written),
      .rpt_dropped  (rpt.dropped),
      .rpt_axi_error(rpt.axi_error),
      .expired      (sched.expired),
      .desc_error   (desc_error),
      .read_error   (read_error),
      .drained      (drained),
      .fft_sat      (fft_stat.sat),
      .subframe     (subframe),
      .dring_cons   (dring_cons),
      .rring_wr     (rpt.wr_index),
      .slots_used   (slots_used),
      .enable       (enable),
      .aborting     (aborting),
      .dring_base   (dring_base),
      .dring_log2   (dring_log2),
      .dring_prod   (dring_prod),
      .rring_base   (rpt.ring_base),
      .rring_log2   (rpt.ring_log2),
      .rring_rd     (rpt.rd_index),
      .thresh_a     (thresh_a),
      .thresh_b     (thresh_b),
      .sidelobe     (sidelobe),
      .pre_thresh   (pre_thresh),
      .budget       (budget),
      .guard        (guard),
      .weight       (sched.weight),
      .irq          (irq)
  );

  // descriptor reads
  ykp_desc_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_req   (fetch_req),
      .fetch_addr  (fetch_addr),
      .fetch_taken (fetch_taken),
      .beat_valid  (beat_valid),
      .beat_data   (beat_data),
      .beat_error  (beat_error),
      .beat_last   (beat_last),
      .read_pending(read_pending),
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
      .axi_rready  (axi_rready)
  );

  // per-cell fetch, slots and arming
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    ykp_cell_ctrl u_cell (
        .clk            (clk),
        .rst_n          (rst_n),
        .enable         (enable[c]),
        .aborting       (aborting[c]),
        .dring_base     (dring_base[c]),
        .dring_log2     (dring_log2[c]),
        .dring_prod     (dring_prod[c]),
        .thresh_a       (thresh_a[c]),
        .thresh_b       (thresh_b[c]),
        .sidelobe       (sidelobe[c]),
        .pre_thresh     (pre_thresh[c]),
        .budget         (budget[c]),
        .guard          (guard[c]),
        .dring_cons     (dring_cons[c]),
        .slots_used     (slots_used[c]),
        .read_error     (read_error[c]),
        .desc_error     (desc_error[c]),
        .drained        (drained[c]),
        .fetch_req      (fetch_req[c]),
        .fetch_addr     (fetch_addr[c]),
        .fetch_taken    (fetch_taken[c]),
        .beat_valid     (beat_valid[c]),
        .beat_data      (beat_data),
        .beat_error     (beat_error),
        .beat_last      (beat_last),
        .read_pending   (read_pending[c]),
        .wr_pending     (rpt.wr_pending[c]),
        .fft_owed       (sched.owed[c]),
        .arm_valid      (arm_valid[c]),
        .arm_slot       (arm_slot[c]),
        .arm_cfg        (arm_cfg[c]),
        .arm_late_plain (arm_late_plain[c]),
        .arm_late_marker(arm_late_marker[c]),
        .arm_ready      (arm_ready[c]),
        .marker         (marker[c]),
        .subframe       (subframe[c]),
        .cfg            (slot.cfg[c]),
        .slot_free      (slot_free[c]),
        .slot_free_index(slot_free_index),
        .root_we        (root_we[c]),
        .root_slot      (root_wr_slot[c]),
        .root_row       (root_wr_row[c]),
        .root_data      (root_wr_data[c]),
        .rec_valid      (cell_rec_valid[c]),
        .rec            (cell_rec[c]),
        .rec_ack        (cell_rec_ack[c])
    );

    ykp_host_roots u_roots (
        .clk    (clk),
        .we     (root_we[c]),
        .wr_slot(root_wr_slot[c]),
        .wr_row (root_wr_row[c]),
        .wr_data(root_wr_data[c]),
        .rd_slot(slot.root_slot),
        .rd_pos (slot.root_pos),
        .rd_data(root_rd_data[c])
    );
  end

  // root lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_cell_q <= '0;
    end else begin
      root_cell_q <= slot.root_cell;
    end
  end

  assign slot.root_data = root_rd_data[root_cell_q];

  // error records, round robin and held until accepted
  always_comb begin
    if (rec_lock_q) begin
      host_rec_cell = rec_lock_cell_q;
    end else if (cell_rec_valid[~rec_last_q]) begin
      host_rec_cell = ~rec_last_q;
    end else begin
      host_rec_cell = rec_last_q;
    end
  end

  assign host_rec_valid = cell_rec_valid[host_rec_cell];
  assign host_rec = cell_rec[host_rec_cell];
  assign host_rec_ready = rec.host_ready;

  always_comb begin
    cell_rec_ack = '0;
    cell_rec_ack[host_rec_cell] = host_rec_valid && host_rec_ready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_lock_q      <= 1'b0;
      rec_lock_cell_q <= '0;
      rec_last_q      <= '0;
    end else begin
      rec_lock_q      <= host_rec_valid && !host_rec_ready;
      rec_lock_cell_q <= host_rec_cell;
      if (host_rec_valid && host_rec_ready) begin
        rec_last_q <= host_rec_cell;
      end
    end
  end

  assign rec.host_valid = host_rec_valid;
  assign rec.host_cell  = host_rec_cell;
  assign rec.host_rec   = host_rec;

  // the protection attributes carry no meaning for these registers
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
