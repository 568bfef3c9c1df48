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

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned ColW = 15;
  localparam int unsigned ChunkBytes = ChunkSubcarriers * AxiStrbW;
  localparam int unsigned RbBytes = RbSubcarriers * AxiStrbW;
  localparam int unsigned PageBeatsW = 9;
  localparam int unsigned ProductW = StrideW + SymbolW;

  typedef struct packed {
    cell_t cell_id;
    addr_t dmrs_row;
    addr_t data_row;
    logic [StrideW-1:0] stride;
    logic ext_cp;
    logic [2:0] data_count;
    logic [RbW-1:0] num_rb;
  } read_item_t;

  // row addresses of the item, taken at fire
  read_item_t new_item;
  addr_t row_base;
  logic [ProductW-1:0] dmrs_offset;
  logic [ProductW-1:0] data_offset;
  logic [SymbolW-1:0] first_data_symbol;

  assign first_data_symbol = data_symbol(item.ext_cp, item.slot, 3'd0);
  assign dmrs_offset = ProductW'(dmrs_symbol(item.ext_cp, item.slot)) * ProductW'(item.stride);
  assign data_offset = ProductW'(first_data_symbol) * ProductW'(item.stride);
  assign row_base = item.grid_addr + addr_t'(item.first_rb) * addr_t'(RbBytes);

  always_comb begin
    new_item.cell_id = item.cell_id;
    new_item.dmrs_row = row_base + addr_t'(dmrs_offset);
    new_item.data_row = row_base + addr_t'(data_offset);
    new_item.stride = item.stride;
    new_item.ext_cp = item.ext_cp;
    new_item.data_count = data_symbol_count(item.ext_cp, item.shortened, item.slot);
    new_item.num_rb = item.num_rb;
  end

  // item queue
  logic [QueueDepth-1:0] queue_valid_q;
  read_item_t [QueueDepth-1:0] queue_q;
  logic queue_pop;
  logic [QueueDepth-1:0] queue_keep;
  logic push_keep;

  assign item_ready = !queue_valid_q[QueueDepth-1];
  assign queue_keep[0] = queue_valid_q[0] && !abort[queue_q[0].cell_id] && !queue_pop;
  assign queue_keep[1] = queue_valid_q[1] && !abort[queue_q[1].cell_id];
  assign push_keep = item_valid && item_fire && !abort[item.cell_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_q <= '0;
    end else begin
      queue_valid_q <= '0;
      if (queue_keep[0]) begin
        queue_valid_q[0] <= 1'b1;
        if (queue_keep[1]) begin
          queue_valid_q[1] <= 1'b1;
        end else if (push_keep) begin
          queue_valid_q[1] <= 1'b1;
          queue_q[1] <= new_item;
        end
      end else if (queue_keep[1]) begin
        queue_valid_q[0] <= 1'b1;
        queue_q[0] <= queue_q[1];
        if (push_keep) begin
          queue_valid_q[1] <= 1'b1;
          queue_q[1] <= new_item;
        end
      end else if (push_keep) begin
        queue_valid_q[0] <= 1'b1;
        queue_q[0] <= new_item;
      end
    end
  end

  // walk over passes, chunks and data symbols
  logic walk_valid_q;
  read_item_t walk_q;
  logic [1:0] pass_q;
  logic [ChunkW-1:0] dmrs_chunk_q;
  logic [ColW-1:0] dmrs_col_q;
  logic [ChunkW-1:0] data_chunk_q;
  logic [ColW-1:0] data_col_q;
  logic [2:0] symbol_q;
  addr_t data_addr_q;

  logic [ChunkW-1:0] last_chunk;
  logic dmrs_turn;
  logic dmrs_pass_end;
  logic symbol_end;
  logic read_item_last;
  logic step_twice;
  logic walk_load;
  logic walk_next;
  addr_t read_addr;
  logic [5:0] read_beats;

  assign last_chunk = chunk_count(walk_q.num_rb) - ChunkW'(1);
  assign dmrs_turn = (pass_q != 2'd3) ||
      (dmrs_chunk_q <= last_chunk && dmrs_chunk_q <= data_chunk_q + ChunkW'(2));
  assign dmrs_pass_end = dmrs_chunk_q == last_chunk;
  assign symbol_end = symbol_q == walk_q.data_count - 3'd1;
  assign read_item_last = !dmrs_turn && data_chunk_q == last_chunk && symbol_end;
  assign step_twice = walk_q.ext_cp ? (symbol_q == 3'd1) : (symbol_q == 3'd2);
  assign read_addr = dmrs_turn ? walk_q.dmrs_row + addr_t'(dmrs_col_q)
                               : data_addr_q + addr_t'(data_col_q);
  assign read_beats = chunk_length(walk_q.num_rb, dmrs_turn ? dmrs_chunk_q : data_chunk_q);

  assign queue_pop = !walk_valid_q && queue_valid_q[0] && !abort[queue_q[0].cell_id];
  assign walk_load = queue_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
      walk_q <= '0;
      pass_q <= 2'd1;
      dmrs_chunk_q <= '0;
      dmrs_col_q <= '0;
      data_chunk_q <= '0;
      data_col_q <= '0;
      symbol_q <= '0;
      data_addr_q <= '0;
    end else if (walk_load) begin
      walk_valid_q <= 1'b1;
      walk_q <= queue_q[0];
      pass_q <= 2'd1;
      dmrs_chunk_q <= '0;
      dmrs_col_q <= '0;
      data_chunk_q <= '0;
      data_col_q <= '0;
      symbol_q <= '0;
      data_addr_q <= queue_q[0].data_row;
    end else if (walk_valid_q && abort[walk_q.cell_id]) begin
      walk_valid_q <= 1'b0;
    end else if (walk_next) begin
      if (dmrs_turn) begin
        if (dmrs_pass_end && pass_q != 2'd3) begin
          pass_q <= pass_q + 2'd1;
          dmrs_chunk_q <= '0;
          dmrs_col_q <= '0;
        end else begin
          dmrs_chunk_q <= dmrs_chunk_q + ChunkW'(1);
          dmrs_col_q   <= dmrs_col_q + ColW'(ChunkBytes);
        end
      end else if (symbol_end) begin
        symbol_q <= '0;
        data_addr_q <= walk_q.data_row;
        data_chunk_q <= data_chunk_q + ChunkW'(1);
        data_col_q <= data_col_q + ColW'(ChunkBytes);
        if (read_item_last) walk_valid_q <= 1'b0;
      end else begin
        symbol_q <= symbol_q + 3'd1;
        data_addr_q <= data_addr_q + (step_twice ? addr_t'({walk_q.stride, 1'b0}) : addr_t'(walk_q.stride));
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

  logic [PageBeatsW-1:0] page_room;
  logic piece_final;
  logic cur_free;

  assign page_room = PageBeatsW'(PageBytes / AxiStrbW) - PageBeatsW'(cur_addr_q[11:4]);
  assign piece_final = PageBeatsW'(cur_left_q) <= page_room;
  assign piece_beats = piece_final ? cur_left_q : page_room[5:0];
  assign cur_free = !cur_valid_q || (piece_take && piece_final) || abort[cur_cell_q];
  assign walk_next = walk_valid_q && !walk_load && !abort[walk_q.cell_id] && cur_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_addr_q <= '0;
      cur_left_q <= '0;
      cur_cell_q <= '0;
      cur_data_q <= 1'b0;
      cur_pass_q <= '0;
      cur_pass_last_q <= 1'b0;
      cur_item_last_q <= 1'b0;
    end else if (walk_next) begin
      cur_valid_q <= 1'b1;
      cur_addr_q <= read_addr;
      cur_left_q <= read_beats;
      cur_cell_q <= walk_q.cell_id;
      cur_data_q <= !dmrs_turn;
      cur_pass_q <= dmrs_turn ? pass_q : 2'd0;
      cur_pass_last_q <= dmrs_turn ? dmrs_pass_end : read_item_last;
      cur_item_last_q <= read_item_last;
    end else if (cur_free) begin
      cur_valid_q <= 1'b0;
    end else if (piece_take) begin
      cur_addr_q <= cur_addr_q + addr_t'({piece_beats, 4'd0});
      cur_left_q <= cur_left_q - piece_beats;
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
    assign busy[c] = (queue_valid_q[0] && queue_q[0].cell_id == cell_t'(c)) ||
        (queue_valid_q[1] && queue_q[1].cell_id == cell_t'(c)) ||
        (walk_valid_q && walk_q.cell_id == cell_t'(c)) || (cur_valid_q && cur_cell_q == cell_t'(c));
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
