module ykp_ul_rd_error_equiv
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic arready,
    input logic [AxiIdW-1:0] rid,
    input logic [AxiDataW-1:0] rdata,
    input logic [1:0] rresp,
    input logic rlast,
    input logic rvalid,

    input logic item_valid,
    input item_t item,
    input logic ref_ready,
    input logic chest_ready,
    input logic mmse_ready,
    input logic eq_ready,
    input logic wr_ready,
    input logic dmrs_ready,
    input logic data_ready,
    input logic rdstat_ready,
    input logic [NumCells-1:0] rd_abort,

    input logic desc_ready,
    input logic release_valid,
    input cell_t release_cell,
    input logic [DescSlotW-1:0] release_slot,
    input logic [NumCells-1:0] enable,
    input logic [NumCells-1:0] fetch_abort,
    input addr_t [NumCells-1:0] dring_base,
    input logic [NumCells-1:0][RingLog2W-1:0] dring_log2,
    input logic [NumCells-1:0][RingIdxW-1:0] dring_prod
);

  // The reader is proved at a 16-beat return buffer. At the full 256 beats the step proof did not
  // finish in 10 minutes. The error bit's path does not depend on these sizes.
  localparam int unsigned SmallBeats = 16;
  localparam int unsigned SmallPieces = 4;
  localparam int unsigned SmallFetch = 2;
  localparam int unsigned StoreAddrW = CellW + DescSlotW + AllocW;

  // composite outputs seen outside the reader and the descriptor fetch
  typedef struct packed {
    logic [AxiIdW-1:0] arid;
    logic [AxiAddrW-1:0] araddr;
    logic [AxiLenW-1:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arlock;
    logic [3:0] arcache;
    logic [2:0] arprot;
    logic [3:0] arqos;
    logic arvalid;
    logic rready;
    logic item_ready;
    logic dmrs_valid;
    sample_t [NumAntennas-1:0] dmrs_data;
    logic [1:0] dmrs_pass;
    logic dmrs_last;
    cell_t dmrs_cell;
    logic data_valid;
    sample_t [NumAntennas-1:0] data_data;
    logic [1:0] data_pass;
    logic data_last;
    cell_t data_cell;
    logic rdstat_valid;
    cell_t rdstat_cell;
    logic rdstat_error;
    logic [NumCells-1:0] rd_busy;
    logic desc_valid;
    cell_t desc_cell;
    logic [DescSlotW-1:0] desc_slot;
    logic [RingIdxW-1:0] desc_index;
    logic desc_error;
    tag_t desc_tag;
    addr_t desc_grid_addr;
    logic [StrideW-1:0] desc_stride;
    logic desc_ext_cp;
    logic [AllocCountW-1:0] desc_alloc_count;
    logic [NumCells-1:0][RingIdxW-1:0] dring_cons;
    logic [NumCells-1:0][1:0] held;
    logic [NumCells-1:0] fetch_error;
    logic [NumCells-1:0] fetch_busy;
    logic store_wr_en;
    logic [StoreAddrW-1:0] store_wr_addr;
    alloc_t store_wr_data;
  } seen_t;

  seen_t gold_seen;
  seen_t mutant_seen;

  // unchanged reader and its descriptor fetch
  ykp_ul_fetch_if gold_fetch ();
  ykp_ul_desc_if gold_desc ();
  ykp_ul_item_if gold_item ();
  ykp_ul_beat_if gold_dmrs ();
  ykp_ul_beat_if gold_data ();
  ykp_ul_rdstat_if gold_rdstat ();
  ykp_ul_ctl_if gold_ctl ();

  always_comb begin
    gold_item.valid = item_valid;
    gold_item.item = item;
    gold_item.ref_ready = ref_ready;
    gold_item.chest_ready = chest_ready;
    gold_item.mmse_ready = mmse_ready;
    gold_item.eq_ready = eq_ready;
    gold_item.wr_ready = wr_ready;
    gold_dmrs.ready = dmrs_ready;
    gold_data.ready = data_ready;
    gold_rdstat.ready = rdstat_ready;
    gold_ctl.abort = rd_abort;
    gold_desc.ready = desc_ready;
    gold_desc.release_valid = release_valid;
    gold_desc.release_cell = release_cell;
    gold_desc.release_slot = release_slot;
  end

  ykp_ul_rd #(
      .Beats(SmallBeats),
      .PieceDepth(SmallPieces),
      .FetchDepth(SmallFetch)
  ) u_gold_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (gold_seen.arid),
      .araddr (gold_seen.araddr),
      .arlen  (gold_seen.arlen),
      .arsize (gold_seen.arsize),
      .arburst(gold_seen.arburst),
      .arlock (gold_seen.arlock),
      .arcache(gold_seen.arcache),
      .arprot (gold_seen.arprot),
      .arqos  (gold_seen.arqos),
      .arvalid(gold_seen.arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (gold_seen.rready),
      .fetch  (gold_fetch.rd),
      .item   (gold_item.rd),
      .dmrs   (gold_dmrs.src),
      .data   (gold_data.src),
      .rdstat (gold_rdstat.rd),
      .ctl    (gold_ctl.rd)
  );

  ykp_ul_host_fetch #(
      .StoreAddrW(StoreAddrW)
  ) u_gold_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch        (gold_fetch.host),
      .desc         (gold_desc.host),
      .enable       (enable),
      .abort        (fetch_abort),
      .dring_base   (dring_base),
      .dring_log2   (dring_log2),
      .dring_prod   (dring_prod),
      .dring_cons   (gold_seen.dring_cons),
      .held         (gold_seen.held),
      .fetch_error  (gold_seen.fetch_error),
      .busy         (gold_seen.fetch_busy),
      .store_wr_en  (gold_seen.store_wr_en),
      .store_wr_addr(gold_seen.store_wr_addr),
      .store_wr_data(gold_seen.store_wr_data)
  );

  always_comb begin
    gold_seen.item_ready = gold_item.rd_ready;
    gold_seen.dmrs_valid = gold_dmrs.valid;
    gold_seen.dmrs_data = gold_dmrs.data;
    gold_seen.dmrs_pass = gold_dmrs.pass;
    gold_seen.dmrs_last = gold_dmrs.last;
    gold_seen.dmrs_cell = gold_dmrs.cell_id;
    gold_seen.data_valid = gold_data.valid;
    gold_seen.data_data = gold_data.data;
    gold_seen.data_pass = gold_data.pass;
    gold_seen.data_last = gold_data.last;
    gold_seen.data_cell = gold_data.cell_id;
    gold_seen.rdstat_valid = gold_rdstat.valid;
    gold_seen.rdstat_cell = gold_rdstat.cell_id;
    gold_seen.rdstat_error = gold_rdstat.error;
    gold_seen.rd_busy = gold_ctl.rd_busy;
    gold_seen.desc_valid = gold_desc.valid;
    gold_seen.desc_cell = gold_desc.cell_id;
    gold_seen.desc_slot = gold_desc.desc_slot;
    gold_seen.desc_index = gold_desc.desc_index;
    gold_seen.desc_error = gold_desc.desc_error;
    gold_seen.desc_tag = gold_desc.tag;
    gold_seen.desc_grid_addr = gold_desc.grid_addr;
    gold_seen.desc_stride = gold_desc.stride;
    gold_seen.desc_ext_cp = gold_desc.ext_cp;
    gold_seen.desc_alloc_count = gold_desc.alloc_count;
  end

  // mutant reader with a second descriptor fetch
  ykp_ul_fetch_if mutant_fetch ();
  ykp_ul_desc_if mutant_desc ();
  ykp_ul_item_if mutant_item ();
  ykp_ul_beat_if mutant_dmrs ();
  ykp_ul_beat_if mutant_data ();
  ykp_ul_rdstat_if mutant_rdstat ();
  ykp_ul_ctl_if mutant_ctl ();

  always_comb begin
    mutant_item.valid = item_valid;
    mutant_item.item = item;
    mutant_item.ref_ready = ref_ready;
    mutant_item.chest_ready = chest_ready;
    mutant_item.mmse_ready = mmse_ready;
    mutant_item.eq_ready = eq_ready;
    mutant_item.wr_ready = wr_ready;
    mutant_dmrs.ready = dmrs_ready;
    mutant_data.ready = data_ready;
    mutant_rdstat.ready = rdstat_ready;
    mutant_ctl.abort = rd_abort;
    mutant_desc.ready = desc_ready;
    mutant_desc.release_valid = release_valid;
    mutant_desc.release_cell = release_cell;
    mutant_desc.release_slot = release_slot;
  end

  ykp_ul_rd_mutant #(
      .Beats(SmallBeats),
      .PieceDepth(SmallPieces),
      .FetchDepth(SmallFetch)
  ) u_mutant_rd (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (mutant_seen.arid),
      .araddr (mutant_seen.araddr),
      .arlen  (mutant_seen.arlen),
      .arsize (mutant_seen.arsize),
      .arburst(mutant_seen.arburst),
      .arlock (mutant_seen.arlock),
      .arcache(mutant_seen.arcache),
      .arprot (mutant_seen.arprot),
      .arqos  (mutant_seen.arqos),
      .arvalid(mutant_seen.arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (mutant_seen.rready),
      .fetch  (mutant_fetch.rd),
      .item   (mutant_item.rd),
      .dmrs   (mutant_dmrs.src),
      .data   (mutant_data.src),
      .rdstat (mutant_rdstat.rd),
      .ctl    (mutant_ctl.rd)
  );

  ykp_ul_host_fetch #(
      .StoreAddrW(StoreAddrW)
  ) u_mutant_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch        (mutant_fetch.host),
      .desc         (mutant_desc.host),
      .enable       (enable),
      .abort        (fetch_abort),
      .dring_base   (dring_base),
      .dring_log2   (dring_log2),
      .dring_prod   (dring_prod),
      .dring_cons   (mutant_seen.dring_cons),
      .held         (mutant_seen.held),
      .fetch_error  (mutant_seen.fetch_error),
      .busy         (mutant_seen.fetch_busy),
      .store_wr_en  (mutant_seen.store_wr_en),
      .store_wr_addr(mutant_seen.store_wr_addr),
      .store_wr_data(mutant_seen.store_wr_data)
  );

  always_comb begin
    mutant_seen.item_ready = mutant_item.rd_ready;
    mutant_seen.dmrs_valid = mutant_dmrs.valid;
    mutant_seen.dmrs_data = mutant_dmrs.data;
    mutant_seen.dmrs_pass = mutant_dmrs.pass;
    mutant_seen.dmrs_last = mutant_dmrs.last;
    mutant_seen.dmrs_cell = mutant_dmrs.cell_id;
    mutant_seen.data_valid = mutant_data.valid;
    mutant_seen.data_data = mutant_data.data;
    mutant_seen.data_pass = mutant_data.pass;
    mutant_seen.data_last = mutant_data.last;
    mutant_seen.data_cell = mutant_data.cell_id;
    mutant_seen.rdstat_valid = mutant_rdstat.valid;
    mutant_seen.rdstat_cell = mutant_rdstat.cell_id;
    mutant_seen.rdstat_error = mutant_rdstat.error;
    mutant_seen.rd_busy = mutant_ctl.rd_busy;
    mutant_seen.desc_valid = mutant_desc.valid;
    mutant_seen.desc_cell = mutant_desc.cell_id;
    mutant_seen.desc_slot = mutant_desc.desc_slot;
    mutant_seen.desc_index = mutant_desc.desc_index;
    mutant_seen.desc_error = mutant_desc.desc_error;
    mutant_seen.desc_tag = mutant_desc.tag;
    mutant_seen.desc_grid_addr = mutant_desc.grid_addr;
    mutant_seen.desc_stride = mutant_desc.stride;
    mutant_seen.desc_ext_cp = mutant_desc.ext_cp;
    mutant_seen.desc_alloc_count = mutant_desc.alloc_count;
  end

  // every register of both copies except the two fetch error bits
`define YKP_SAME(path) (u_gold_``path == u_mutant_``path)
`define YKP_STATE(check) \
    check (`YKP_SAME(rd.arid)); \
    check (`YKP_SAME(rd.araddr)); \
    check (`YKP_SAME(rd.arlen)); \
    check (`YKP_SAME(rd.arvalid)); \
    check (`YKP_SAME(rd.last_fetch_q)); \
    check (`YKP_SAME(rd.rready_q)); \
    check (`YKP_SAME(rd.fetch_active_q)); \
    check (`YKP_SAME(rd.fetch_addr_q)); \
    check (`YKP_SAME(rd.fetch_left_q)); \
    check (`YKP_SAME(rd.fetch_cell_q)); \
    check (`YKP_SAME(rd.fetch_pieces_q)); \
    check (`YKP_SAME(rd.rsp_valid_q)); \
    check (`YKP_SAME(rd.rsp_data_q)); \
    check (`YKP_SAME(rd.rsp_last_q)); \
    check (`YKP_SAME(rd.rsp_cell_q)); \
    check (`YKP_SAME(rd.u_track.wr_ptr_q)); \
    check (`YKP_SAME(rd.u_track.rd_ptr_q)); \
    check (`YKP_SAME(rd.u_track.count_q)); \
    check (`YKP_SAME(rd.u_gen.queue_valid_q)); \
    check (`YKP_SAME(rd.u_gen.queue_q)); \
    check (`YKP_SAME(rd.u_gen.walk_state_q)); \
    check (`YKP_SAME(rd.u_gen.walk_q)); \
    check (`YKP_SAME(rd.u_gen.dmrs_offset_q)); \
    check (`YKP_SAME(rd.u_gen.data_offset_q)); \
    check (`YKP_SAME(rd.u_gen.dmrs_low_q)); \
    check (`YKP_SAME(rd.u_gen.data_low_q)); \
    check (`YKP_SAME(rd.u_gen.dmrs_row_q)); \
    check (`YKP_SAME(rd.u_gen.last_chunk_q)); \
    check (`YKP_SAME(rd.u_gen.pass_q)); \
    check (`YKP_SAME(rd.u_gen.dmrs_chunk_q)); \
    check (`YKP_SAME(rd.u_gen.data_chunk_q)); \
    check (`YKP_SAME(rd.u_gen.symbol_q)); \
    check (`YKP_SAME(rd.u_gen.dmrs_addr_q)); \
    check (`YKP_SAME(rd.u_gen.data_base_q)); \
    check (`YKP_SAME(rd.u_gen.data_addr_q)); \
    check (`YKP_SAME(rd.u_gen.data_step_q)); \
    check (`YKP_SAME(rd.u_gen.cur_valid_q)); \
    check (`YKP_SAME(rd.u_gen.cur_addr_q)); \
    check (`YKP_SAME(rd.u_gen.cur_beats_q)); \
    check (`YKP_SAME(rd.u_gen.cur_cell_q)); \
    check (`YKP_SAME(rd.u_gen.cur_data_q)); \
    check (`YKP_SAME(rd.u_gen.cur_pass_q)); \
    check (`YKP_SAME(rd.u_gen.cur_pass_last_q)); \
    check (`YKP_SAME(rd.u_gen.cur_item_last_q)); \
    check (`YKP_SAME(rd.u_gen.cur_final_q)); \
    check (`YKP_SAME(rd.u_gen.cur_left_q)); \
    check (`YKP_SAME(rd.u_buf.piece_error_q)); \
    check (`YKP_SAME(rd.u_buf.push_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.arrive_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.head_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.piece_count_q)); \
    check (`YKP_SAME(rd.u_buf.wr_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.rd_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.arrived_q)); \
    check (`YKP_SAME(rd.u_buf.credit_q)); \
    check (`YKP_SAME(rd.u_buf.beat_idx_q)); \
    check (`YKP_SAME(rd.u_buf.skid_used_q)); \
    check (`YKP_SAME(rd.u_buf.item_error_q)); \
    check (`YKP_SAME(rd.u_buf.stage_valid_q)); \
    check (`YKP_SAME(rd.u_buf.stage_side_q)); \
    check (`YKP_SAME(rd.u_buf.out_valid_q)); \
    check (`YKP_SAME(rd.u_buf.out_q)); \
    check (`YKP_SAME(rd.u_buf.cell_flow_q)); \
    check (`YKP_SAME(rd.u_buf.cell_pieces_q)); \
    check (`YKP_SAME(rd.u_buf.cell_stats_q)); \
    check (`YKP_SAME(rd.u_buf.u_ram.array_q)); \
    check (`YKP_SAME(rd.u_buf.u_ram.rd_data)); \
    check (`YKP_SAME(rd.u_buf.u_skid.wr_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.u_skid.rd_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.u_skid.count_q)); \
    check (`YKP_SAME(rd.u_buf.u_stat.wr_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.u_stat.rd_ptr_q)); \
    check (`YKP_SAME(rd.u_buf.u_stat.count_q)); \
    check (`YKP_SAME(host.beat_valid_q)); \
    check (`YKP_SAME(host.beat_cell_q)); \
    check (`YKP_SAME(host.beat_data_q)); \
    check (`YKP_SAME(host.state_q)); \
    check (`YKP_SAME(host.desc_q)); \
    check (`YKP_SAME(host.slot_used_q)); \
    check (`YKP_SAME(host.cons_q)); \
    check (`YKP_SAME(host.entry_offset_q)); \
    check (`YKP_SAME(host.entry_addr_q)); \
    check (`YKP_SAME(host.discard_q)); \
    check (`YKP_SAME(host.read_error_q)); \
    check (`YKP_SAME(host.beat_count_q)); \
    check (`YKP_SAME(host.partial_q)); \
    check (`YKP_SAME(host.req_valid_q)); \
    check (`YKP_SAME(host.req_addr_q)); \
    check (`YKP_SAME(host.req_beats_q)); \
    check (`YKP_SAME(host.req_cell_q)); \
    check (`YKP_SAME(host.req_last_q)); \
    check (`YKP_SAME(host.hand_last_q)); \
    check (`YKP_SAME(host.hand_cur_q)); \
    check (`YKP_SAME(host.hand_hold_q)); \
    check (`YKP_SAME(host.store_wr_en)); \
    check (`YKP_SAME(host.store_wr_addr)); \
    check (`YKP_SAME(host.store_wr_data)); \
    for (int i = 0; i < SmallFetch; i++) begin \
      check (`YKP_SAME(rd.u_track.entry_q[i])); \
    end \
    for (int i = 0; i < 4; i++) begin \
      check (`YKP_SAME(rd.u_buf.u_skid.entry_q[i])); \
    end \
    for (int i = 0; i < 2; i++) begin \
      check (`YKP_SAME(rd.u_buf.u_stat.entry_q[i])); \
    end \
    for (int i = 0; i < SmallPieces; i++) begin \
      check (`YKP_SAME(rd.u_buf.piece_q[i])); \
    end \
    for (int i = 0; i < SmallBeats; i++) begin \
      check (`YKP_SAME(rd.u_buf.u_ram.mem[i])); \
    end

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  // Both copies power up in one state, the error bits aside. Unreset storage such as the return
  // RAM would otherwise differ between two unchanged copies and reach the beat outputs.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      `YKP_STATE(assume)
    end
  end

  // Registers stay equal, so that the step proof holds at depth one. Each is its own assertion
  // because the solvers substitute only equalities that stand alone.
  always_comb begin
    `YKP_STATE(assert)
  end

`undef YKP_STATE
`undef YKP_SAME

  // outputs, and the error bits wherever they are read
  always_comb begin
    if (started_q) begin
      ap_same_outputs : assert (gold_seen == mutant_seen);
      ap_same_response_error :
      assert (!u_gold_rd.rsp_valid_q || u_gold_rd.rsp_error_q == u_mutant_rd.rsp_error_q);
      ap_same_beat_error :
      assert (!u_gold_host.beat_valid_q || u_gold_host.beat_error_q == u_mutant_host.beat_error_q);
    end
  end

  // the fault shows after reset, and error beats reach both fetches
  always_comb begin
    if (started_q) begin
      cp_error_differs : cover (u_gold_rd.rsp_error_q != u_mutant_rd.rsp_error_q);
      cp_error_beat :
      cover (u_gold_host.beat_valid_q && u_gold_host.beat_error_q
          && u_mutant_host.beat_valid_q && u_mutant_host.beat_error_q);
      cp_fetch_error : cover (gold_seen.fetch_error != '0 && mutant_seen.fetch_error != '0);
    end
  end

endmodule
