module ykp_ul_eq_out
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Places = 4,
    parameter int unsigned PlaceW = 2,
    parameter int unsigned BeatIdxW = 4,
    parameter int unsigned ByteOffsetW = 17
) (
    input logic clk,
    input logic rst_n,

    // place for the next data symbol
    output logic                    place_free,
    output logic  [     PlaceW-1:0] fill_place,
    input  logic                    reserve,
    input  cell_t                   reserve_cell,
    input  logic  [LayerCountW-1:0] reserve_layers,
    input  logic  [   BeatIdxW-1:0] reserve_beats,
    input  logic                    reserve_item_last,

    // burst addresses of the place reserved a cycle earlier
    input logic                    addr_valid,
    input logic  [     PlaceW-1:0] addr_place,
    input addr_t [  MaxLayers-1:0] addr_base,
    input logic  [ByteOffsetW-1:0] addr_offset,

    // equalized subcarriers of all layers
    input logic                    result_valid,
    input logic    [   PlaceW-1:0] result_place,
    input logic    [ BeatIdxW-1:0] result_beat,
    input logic    [          1:0] result_lane,
    input logic                    result_symbol_last,
    input sample_t [MaxLayers-1:0] result,

    input  logic [NumCells-1:0] abort,
    input  logic [NumCells-1:0] pipe_busy,
    output logic [NumCells-1:0] busy,

    ykp_ul_out_if.eq out
);

  localparam int unsigned Lanes = 4;
  localparam int unsigned LayerIdxW = 2;
  localparam int unsigned RamAddrW = PlaceW + LayerIdxW + BeatIdxW;
  localparam int unsigned RamDepth = 1 << RamAddrW;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned OccW = 3;
  localparam int unsigned FifoW = AxiDataW + AxiAddrW + 3 + CellW;

  logic live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // place ring
  logic [PlaceW-1:0] fill_ptr_q;
  logic [PlaceW-1:0] drain_ptr_q;
  logic [PlaceW:0] used_q;
  logic [Places-1:0] filled_q;
  cell_t [Places-1:0] place_cell_q;
  logic [Places-1:0][LayerCountW-1:0] place_layers_q;
  logic [Places-1:0][BeatIdxW-1:0] place_beats_q;
  addr_t [Places-1:0][MaxLayers-1:0] place_addr_q;
  logic [Places-1:0] place_item_last_q;

  assign place_free = live_q && (used_q < (PlaceW + 1)'(Places));
  assign fill_place = fill_ptr_q;

  // packing of four subcarriers per beat, layer 0 written at once and the others in the next cycles
  logic [MaxLayers-1:0][Lanes-2:0][CplxW-1:0] pack_q;
  logic [MaxLayers-2:0][AxiDataW-1:0] hold_q;
  logic [1:0] hold_count_q;
  logic [PlaceW-1:0] hold_place_q;
  logic [BeatIdxW-1:0] hold_beat_q;
  logic hold_last_q;

  logic ram_wr_en;
  logic [RamAddrW-1:0] ram_wr_addr;
  logic [AxiDataW-1:0] ram_wr_data;
  logic fill_done;

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    fill_done   = 1'b0;
    if (result_valid && result_lane == 2'd3) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = {result_place, LayerIdxW'(0), result_beat};
      ram_wr_data = {result[0], pack_q[0][2], pack_q[0][1], pack_q[0][0]};
    end else if (hold_count_q != '0) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = {hold_place_q, LayerIdxW'(2'd3 - hold_count_q + 2'd1), hold_beat_q};
      ram_wr_data = hold_q[0];
      fill_done   = hold_last_q && hold_count_q == 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      for (int l = 0; l < MaxLayers; l++) begin
        if (result_lane != 2'd3) pack_q[l][result_lane] <= result[l];
      end
    end
    if (result_valid && result_lane == 2'd3) begin
      for (int l = 1; l < MaxLayers; l++) begin
        hold_q[l-1] <= {result[l], pack_q[l][2], pack_q[l][1], pack_q[l][0]};
      end
      hold_place_q <= result_place;
      hold_beat_q  <= result_beat;
      hold_last_q  <= result_symbol_last;
    end else if (hold_count_q != '0) begin
      for (int l = 0; l < MaxLayers - 2; l++) hold_q[l] <= hold_q[l+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) hold_count_q <= '0;
    else if (result_valid && result_lane == 2'd3) hold_count_q <= 2'd3;
    else if (hold_count_q != '0) hold_count_q <= hold_count_q - 1'b1;
  end

  // symbol store
  logic ram_rd_en;
  logic [RamAddrW-1:0] ram_rd_addr;
  logic [AxiDataW-1:0] ram_rd_data;

  ykp_ram_2p #(
      .Depth(RamDepth),
      .Width(AxiDataW)
  ) u_store (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // burst reading
  logic [LayerIdxW-1:0] drain_layer_q;
  logic [BeatIdxW-1:0] drain_beat_q;
  logic [OccW-1:0] occupancy_q;
  logic [NumCells-1:0][OccW-1:0] cell_occupancy_q;
  logic fifo_pop;
  logic [FifoW-1:0] fifo_head;
  logic fifo_empty;
  logic fifo_full;

  cell_t drain_cell;
  logic drain_active;
  logic drain_abort;
  logic drain_hold_busy;
  logic last_beat;
  logic last_layer;
  logic release_place;

  assign drain_cell = place_cell_q[drain_ptr_q];
  assign drain_active = live_q && used_q != '0;
  assign drain_hold_busy = hold_count_q != '0 && hold_place_q == drain_ptr_q;
  assign drain_abort = drain_active && abort[drain_cell] && drain_beat_q == '0;
  assign last_beat = drain_beat_q == place_beats_q[drain_ptr_q] - 1'b1;
  assign last_layer = {1'b0, drain_layer_q} == place_layers_q[drain_ptr_q] - 1'b1;

  always_comb begin
    ram_rd_en = 1'b0;
    release_place = 1'b0;
    if (drain_abort) begin
      release_place = filled_q[drain_ptr_q] ||
          (!pipe_busy[drain_cell] && !drain_hold_busy && !(result_valid && result_place == drain_ptr_q));
    end else if (drain_active && filled_q[drain_ptr_q] && occupancy_q < OccW'(FifoDepth)) begin
      ram_rd_en = 1'b1;
      release_place = last_beat && last_layer;
    end
  end

  assign ram_rd_addr = {drain_ptr_q, drain_layer_q, drain_beat_q};

  // read tags follow the two-cycle read
  logic [1:0] tag_valid_q;
  logic [1:0][AxiAddrW-1:0] tag_addr_q;
  logic [1:0] tag_first_q;
  logic [1:0] tag_last_q;
  logic [1:0] tag_item_last_q;
  cell_t [1:0] tag_cell_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tag_valid_q <= '0;
    else tag_valid_q <= {tag_valid_q[0], ram_rd_en};
    tag_addr_q[0] <= place_addr_q[drain_ptr_q][drain_layer_q];
    tag_first_q[0] <= drain_beat_q == '0;
    tag_last_q[0] <= last_beat;
    tag_item_last_q[0] <= last_beat && last_layer && place_item_last_q[drain_ptr_q];
    tag_cell_q[0] <= drain_cell;
    tag_addr_q[1] <= tag_addr_q[0];
    tag_first_q[1] <= tag_first_q[0];
    tag_last_q[1] <= tag_last_q[0];
    tag_item_last_q[1] <= tag_item_last_q[0];
    tag_cell_q[1] <= tag_cell_q[0];
  end

  ykp_fe_fifo #(
      .Width(FifoW),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(tag_valid_q[1]),
      .push_data({
        ram_rd_data, tag_addr_q[1], tag_first_q[1], tag_last_q[1], tag_item_last_q[1], tag_cell_q[1]
      }),
      .pop(fifo_pop),
      .pop_data(fifo_head),
      .empty(fifo_empty),
      .full(fifo_full)
  );

  assign out.valid = rst_n && live_q && !fifo_empty;
  assign fifo_pop = out.valid && out.ready;
  assign {out.data, out.addr, out.first, out.last, out.item_last, out.cell_id} = fifo_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy_q <= '0;
      cell_occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'(ram_rd_en) - OccW'(fifo_pop);
      for (int c = 0; c < NumCells; c++) begin
        cell_occupancy_q[c] <= cell_occupancy_q[c] + OccW'(ram_rd_en && drain_cell == cell_t'(c)) -
            OccW'(fifo_pop && out.cell_id == cell_t'(c));
      end
    end
  end

  // ring pointers and drain position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr_q <= '0;
      drain_ptr_q <= '0;
      used_q <= '0;
      filled_q <= '0;
      drain_layer_q <= '0;
      drain_beat_q <= '0;
    end else begin
      if (reserve) fill_ptr_q <= fill_ptr_q + 1'b1;
      if (release_place) drain_ptr_q <= drain_ptr_q + 1'b1;
      used_q <= used_q + (PlaceW + 1)'(reserve) - (PlaceW + 1)'(release_place);
      if (fill_done) filled_q[hold_place_q] <= 1'b1;
      if (release_place) filled_q[drain_ptr_q] <= 1'b0;
      if (release_place) begin
        drain_layer_q <= '0;
        drain_beat_q  <= '0;
      end else if (ram_rd_en) begin
        if (last_beat) begin
          drain_beat_q  <= '0;
          drain_layer_q <= drain_layer_q + 1'b1;
        end else begin
          drain_beat_q <= drain_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      place_cell_q[fill_ptr_q] <= reserve_cell;
      place_layers_q[fill_ptr_q] <= reserve_layers;
      place_beats_q[fill_ptr_q] <= reserve_beats;
      place_item_last_q[fill_ptr_q] <= reserve_item_last;
    end
    if (addr_valid) begin
      for (int l = 0; l < MaxLayers; l++)
      place_addr_q[addr_place][l] <= addr_base[l] + addr_t'(addr_offset);
    end
  end

  // work of each cell
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      busy[c] = cell_occupancy_q[c] != '0;
      for (int p = 0; p < Places; p++) begin
        if (PlaceW'(p - int'(drain_ptr_q)) < used_q[PlaceW-1:0] || used_q == (PlaceW + 1)'(Places)) begin
          if (place_cell_q[p] == cell_t'(c)) busy[c] = 1'b1;
        end
      end
    end
  end

  logic unused_fifo_full;
  assign unused_fifo_full = fifo_full;

endmodule
