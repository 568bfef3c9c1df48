module ykp_ul_rd_gen
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumCells-1:0] abort,

    // items from the scheduler
    input  logic  item_valid,
    input  logic  item_fire,
    input  item_t item,
    output logic  item_ready,

    // next piece of the read order, split at 4 KB
    output logic piece_valid,
    output addr_t piece_addr,
    output logic [5:0] piece_beats,
    output cell_t piece_cell,
    output logic piece_data,
    output logic [1:0] piece_pass,
    output logic piece_pass_last,
    output logic piece_item_last,
    input logic piece_take,

    output logic [NumCells-1:0] busy
);

  localparam int unsigned ChunkBytes = ChunkSubcarriers * AxiStrbW;
  localparam int unsigned RbBytes = RbSubcarriers * AxiStrbW;
  localparam int unsigned PageBeatsW = 9;
  localparam int unsigned ProductW = StrideW + SymbolW;

  typedef struct packed {
    cell_t cell_id;
    addr_t grid_addr;
    logic [RbW-1:0] first_rb;
    logic [StrideW-1:0] stride;
    logic ext_cp;
    logic slot;
    logic [2:0] data_count;
    logic [RbW-1:0] num_rb;
  } read_item_t;

  // item fields kept at fire, the row addresses follow when the walk loads
  read_item_t new_item;

  always_comb begin
    new_item.cell_id = item.cell_id;
    new_item.grid_addr = item.grid_addr;
    new_item.first_rb = item.first_rb;
    new_item.stride = item.stride;
    new_item.ext_cp = item.ext_cp;
    new_item.slot = item.slot;
    new_item.data_count = data_symbol_count(item.ext_cp, item.shortened, item.slot);
    new_item.num_rb = item.num_rb;
  end

  // item queue, one deep, so that a cell that joins finds at most one item of the other cell
  // granted ahead of its own besides the one being read
  logic queue_valid_q;
  read_item_t queue_q;
  logic queue_pop;
  logic queue_keep;
  logic push_keep;

  assign item_ready = !queue_valid_q;
  assign queue_keep = queue_valid_q && !abort[queue_q.cell_id] && !queue_pop;
  assign push_keep  = item_valid && item_fire && !abort[item.cell_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= 1'b0;
      queue_q <= '0;
    end else begin
      queue_valid_q <= queue_keep || push_keep;
      if (push_keep) queue_q <= new_item;
    end
  end

  // walk over passes, chunks and data symbols
  typedef enum logic [2:0] {
    WalkIdle   = 3'd0,
    WalkOffset = 3'd1,
    WalkLow    = 3'd2,
    WalkHigh   = 3'd3,
    WalkRead   = 3'd4
  } walk_e;

  localparam int unsigned HighW = AxiAddrW - ProductW;

  walk_e walk_state_q;
  read_item_t walk_q;
  logic [ProductW-1:0] dmrs_offset_q;
  logic [ProductW-1:0] data_offset_q;
  logic [ProductW:0] dmrs_low_q;
  logic [ProductW:0] data_low_q;
  addr_t dmrs_row_q;
  addr_t data_row;
  logic [ChunkW-1:0] last_chunk_q;
  logic [1:0] pass_q;
  logic [ChunkW-1:0] dmrs_chunk_q;
  logic [ChunkW-1:0] data_chunk_q;
  logic [2:0] symbol_q;
  addr_t dmrs_addr_q;
  addr_t data_base_q;
  addr_t data_addr_q;
  addr_t data_step_q;

  logic walk_valid;
  logic dmrs_turn;
  logic dmrs_pass_end;
  logic symbol_end;
  logic read_item_last;
  logic step_twice_next;
  logic walk_load;
  logic walk_next;
  addr_t read_addr;
  logic [5:0] read_beats;

  assign walk_valid = walk_state_q != WalkIdle;
  assign dmrs_turn = (pass_q != 2'd3) ||
      (dmrs_chunk_q <= last_chunk_q && dmrs_chunk_q <= data_chunk_q + ChunkW'(2));
  assign dmrs_pass_end = dmrs_chunk_q == last_chunk_q;
  assign symbol_end = symbol_q == walk_q.data_count - 3'd1;
  assign read_item_last = !dmrs_turn && data_chunk_q == last_chunk_q && symbol_end;
  assign step_twice_next = walk_q.ext_cp ? (symbol_q == 3'd0) : (symbol_q == 3'd1);
  assign read_addr = dmrs_turn ? dmrs_addr_q : data_addr_q;
  assign read_beats = chunk_length(walk_q.num_rb, dmrs_turn ? dmrs_chunk_q : data_chunk_q);

  assign queue_pop = !walk_valid && queue_valid_q && !abort[queue_q.cell_id];
  assign walk_load = queue_pop;

  // the row addresses take three cycles after the load, the offsets, then the low bits of the sum
  // with the grid address and then its high bits. The first read of an item waits for them.
  assign data_row = {
    walk_q.grid_addr[AxiAddrW-1:ProductW] + HighW'(data_low_q[ProductW]), data_low_q[ProductW-1:0]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_state_q <= WalkIdle;
      walk_q <= '0;
      dmrs_offset_q <= '0;
      data_offset_q <= '0;
      dmrs_low_q <= '0;
      data_low_q <= '0;
      dmrs_row_q <= '0;
      last_chunk_q <= '0;
      pass_q <= 2'd1;
      dmrs_chunk_q <= '0;
      data_chunk_q <= '0;
      symbol_q <= '0;
      dmrs_addr_q <= '0;
      data_base_q <= '0;
      data_addr_q <= '0;
      data_step_q <= '0;
    end else if (walk_load) begin
      walk_state_q <= WalkOffset;
      walk_q <= queue_q;
    end else if (walk_valid && abort[walk_q.cell_id]) begin
      walk_state_q <= WalkIdle;
    end else if (walk_state_q == WalkOffset) begin
      walk_state_q <= WalkLow;
      dmrs_offset_q <= ProductW'(walk_q.first_rb) * ProductW'(RbBytes) + ProductW'(dmrs_symbol(
          walk_q.ext_cp, walk_q.slot
      )) * ProductW'(walk_q.stride);
      data_offset_q <= ProductW'(walk_q.first_rb) * ProductW'(RbBytes) + ProductW'(data_symbol(
          walk_q.ext_cp, walk_q.slot, 3'd0
      )) * ProductW'(walk_q.stride);
      last_chunk_q <= chunk_count(walk_q.num_rb) - ChunkW'(1);
    end else if (walk_state_q == WalkLow) begin
      walk_state_q <= WalkHigh;
      dmrs_low_q <= (ProductW + 1)'(walk_q.grid_addr[ProductW-1:0]) + (ProductW + 1)'(dmrs_offset_q);
      data_low_q <= (ProductW + 1)'(walk_q.grid_addr[ProductW-1:0]) + (ProductW + 1)'(data_offset_q);
    end else if (walk_state_q == WalkHigh) begin
      walk_state_q <= WalkRead;
      dmrs_row_q <= {
        walk_q.grid_addr[AxiAddrW-1:ProductW] + HighW'(dmrs_low_q[ProductW]),
        dmrs_low_q[ProductW-1:0]
      };
      dmrs_addr_q <= {
        walk_q.grid_addr[AxiAddrW-1:ProductW] + HighW'(dmrs_low_q[ProductW]),
        dmrs_low_q[ProductW-1:0]
      };
      data_base_q <= data_row;
      data_addr_q <= data_row;
      data_step_q <= addr_t'(walk_q.stride);
      pass_q <= 2'd1;
      dmrs_chunk_q <= '0;
      data_chunk_q <= '0;
      symbol_q <= '0;
    end else if (walk_next) begin
      if (dmrs_turn) begin
        if (dmrs_pass_end && pass_q != 2'd3) begin
          pass_q <= pass_q + 2'd1;
          dmrs_chunk_q <= '0;
          dmrs_addr_q <= dmrs_row_q;
        end else begin
          dmrs_chunk_q <= dmrs_chunk_q + ChunkW'(1);
          dmrs_addr_q  <= add_address(dmrs_addr_q, addr_t'(ChunkBytes));
        end
      end else if (symbol_end) begin
        symbol_q <= '0;
        data_base_q <= add_address(data_base_q, addr_t'(ChunkBytes));
        data_addr_q <= add_address(data_base_q, addr_t'(ChunkBytes));
        data_step_q <= addr_t'(walk_q.stride);
        data_chunk_q <= data_chunk_q + ChunkW'(1);
        if (read_item_last) walk_state_q <= WalkIdle;
      end else begin
        symbol_q <= symbol_q + 3'd1;
        data_addr_q <= add_address(data_addr_q, data_step_q);
        data_step_q <= step_twice_next ? addr_t'({walk_q.stride, 1'b0}) : addr_t'(walk_q.stride);
      end
    end
  end

  // current read, cut into pieces at page boundaries
  logic cur_valid_q;
  addr_t cur_addr_q;
  logic [5:0] cur_left_q;
  cell_t cur_cell_q;
  logic cur_data_q;
  logic [1:0] cur_pass_q;
  logic cur_pass_last_q;
  logic cur_item_last_q;

  logic cur_final_q;
  logic [5:0] cur_beats_q;

  logic [5:0] page_room;
  logic [PageBeatsW-1:0] read_room;
  logic read_final;
  logic piece_final;
  logic cur_free;

  // the split of the next piece is kept in registers. A piece that ends at a page boundary leaves
  // at most 47 beats, which always fit the next page.
  assign page_room = 6'(PageBeatsW'(PageBytes / AxiStrbW) - PageBeatsW'(cur_addr_q[11:4]));
  assign read_room = PageBeatsW'(PageBytes / AxiStrbW) - PageBeatsW'(read_addr[11:4]);
  assign read_final = PageBeatsW'(read_beats) <= read_room;
  assign piece_final = cur_final_q;
  assign piece_beats = cur_beats_q;
  assign cur_free = !cur_valid_q || (piece_take && piece_final) || abort[cur_cell_q];
  assign walk_next = walk_state_q == WalkRead && !walk_load && !abort[walk_q.cell_id] && cur_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_addr_q <= '0;
      cur_left_q <= '0;
      cur_final_q <= 1'b0;
      cur_beats_q <= '0;
      cur_cell_q <= '0;
      cur_data_q <= 1'b0;
      cur_pass_q <= '0;
      cur_pass_last_q <= 1'b0;
      cur_item_last_q <= 1'b0;
    end else if (walk_next) begin
      cur_valid_q <= 1'b1;
      cur_addr_q <= read_addr;
      cur_left_q <= read_beats;
      cur_final_q <= read_final;
      cur_beats_q <= read_final ? read_beats : read_room[5:0];
      cur_cell_q <= walk_q.cell_id;
      cur_data_q <= !dmrs_turn;
      cur_pass_q <= dmrs_turn ? pass_q : 2'd0;
      cur_pass_last_q <= dmrs_turn ? dmrs_pass_end : read_item_last;
      cur_item_last_q <= read_item_last;
    end else if (cur_free) begin
      cur_valid_q <= 1'b0;
    end else if (piece_take) begin
      // a piece that is not the last one ends at the page boundary
      cur_addr_q  <= {cur_addr_q[AxiAddrW-1:12] + 1'b1, 8'd0, cur_addr_q[3:0]};
      cur_left_q  <= cur_left_q - page_room;
      cur_final_q <= 1'b1;
      cur_beats_q <= cur_left_q - page_room;
    end
  end

  assign piece_valid = cur_valid_q && !abort[cur_cell_q];
  assign piece_addr = cur_addr_q;
  assign piece_cell = cur_cell_q;
  assign piece_data = cur_data_q;
  assign piece_pass = cur_pass_q;
  assign piece_pass_last = cur_pass_last_q && piece_final;
  assign piece_item_last = cur_item_last_q && piece_final;

  // work held per cell_id
  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign busy[c] = (queue_valid_q && queue_q.cell_id == cell_t'(c)) ||
        (walk_valid && walk_q.cell_id == cell_t'(c)) || (cur_valid_q && cur_cell_q == cell_t'(c));
  end

  logic unused_item;
  assign unused_item = ^{
    item.desc_slot,
    item.alloc,
    item.tag,
    item.layers,
    item.spacing,
    item.smooth,
    item.occ_neg,
    item.shift,
    item.root,
    item.nzc,
    item.phase_list,
    item.out_addr,
    item.noise_floor
  };

endmodule
