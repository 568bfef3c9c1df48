module ykp_ul_host
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    input  logic [         2:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    ykp_ul_fetch_if.host fetch,
    ykp_ul_desc_if.host  desc,
    ykp_ul_alloc_if.host alloc,
    ykp_ul_ctl_if.host   ctl,
    ykp_ul_evt_if.host   evt,

    output logic [NumCells-1:0] irq
);

  localparam int unsigned StoreAddrW = CellW + DescSlotW + AllocW;
  localparam int unsigned StoreDepth = 1 << StoreAddrW;
  localparam int unsigned StoreW = $bits(alloc_t);
  localparam int unsigned AllocLatencyStages = 2;

  logic [NumCells-1:0] enable;
  logic [NumCells-1:0] abort;
  addr_t [NumCells-1:0] dring_base;
  logic [NumCells-1:0][RingLog2W-1:0] dring_log2;
  logic [NumCells-1:0][RingIdxW-1:0] dring_prod;
  logic [NumCells-1:0][RingIdxW-1:0] dring_cons;
  logic [NumCells-1:0][1:0] held;
  logic [NumCells-1:0] fetch_error;
  logic [NumCells-1:0] fetch_busy;
  logic [NumCells-1:0] abort_seen_q;
  logic [NumCells-1:0] idle_q;
  logic [NumCells-1:0] abort_done;
  logic [NumCells-1:0] units_busy;

  logic store_wr_en;
  logic [StoreAddrW-1:0] store_wr_addr;
  alloc_t store_wr_data;
  logic [StoreW-1:0] store_rd_data;
  logic [AllocLatencyStages-1:0] lookup_q;

  // registers
  ykp_ul_host_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .evt        (evt),
      .fetch_error(fetch_error),
      .abort_done (abort_done),
      .dring_cons (dring_cons),
      .held       (held),
      .rring_wr   (ctl.rring_wr),
      .enable     (enable),
      .abort      (abort),
      .dring_base (dring_base),
      .dring_log2 (dring_log2),
      .dring_prod (dring_prod),
      .rring_base (ctl.rring_base),
      .rring_log2 (ctl.rring_log2),
      .rring_rd   (ctl.rring_rd),
      .budget     (ctl.budget),
      .weight     (ctl.weight),
      .noise_floor(ctl.noise_floor),
      .irq        (irq)
  );

  // descriptor fetch
  ykp_ul_host_fetch #(
      .StoreAddrW(StoreAddrW)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch        (fetch),
      .desc         (desc),
      .enable       (enable),
      .abort        (abort),
      .dring_base   (dring_base),
      .dring_log2   (dring_log2),
      .dring_prod   (dring_prod),
      .dring_cons   (dring_cons),
      .held         (held),
      .fetch_error  (fetch_error),
      .busy         (fetch_busy),
      .store_wr_en  (store_wr_en),
      .store_wr_addr(store_wr_addr),
      .store_wr_data(store_wr_data)
  );

  // allocation store, read by the scheduler with the wrapper's two-cycle latency
  ykp_ram_2p #(
      .Depth(StoreDepth),
      .Width(StoreW)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_en  (alloc.req_valid),
      .rd_addr({alloc.req_cell, alloc.req_desc_slot, alloc.req_alloc}),
      .rd_data(store_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) lookup_q <= '0;
    else lookup_q <= {lookup_q[AllocLatencyStages-2:0], alloc.req_valid};
  end

  assign alloc.rsp_valid = lookup_q[AllocLatencyStages-1];
  assign alloc.rsp_alloc = alloc_t'(store_rd_data);

  // abort completes once every unit and the fetch have let go of the cell
  assign units_busy = ctl.sched_busy | ctl.rd_busy | ctl.ref_busy | ctl.chest_busy
      | ctl.mmse_busy | ctl.eq_busy | ctl.wr_busy;

  // the cell must be idle in two cycles running, to cover a record that is passing between
  // two units and is not yet counted as busy by the receiving one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_seen_q <= '0;
      idle_q <= '0;
    end else begin
      abort_seen_q <= abort & ~abort_done;
      idle_q <= ~units_busy & ~fetch_busy;
    end
  end

  assign abort_done = abort & abort_seen_q & idle_q & ~units_busy & ~fetch_busy;
  assign ctl.abort  = abort;

  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
