module ykp_ul_chest_chan
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Slots = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NumCells-1:0] abort,

    input logic push,
    input logic [LayerW-1:0] push_layer,
    input chan_t [NumAntennas-1:0] push_value,
    input cell_t push_cell,
    input logic [LayerCountW-1:0] push_layers,
    input logic [SigmaW-1:0] push_sigma,
    input logic signed [ScaleW-1:0] push_scale,
    input logic push_first,
    input logic push_last,

    ykp_ul_chan_if.chest chan,
    output logic [$clog2(Slots+1)-1:0] groups,
    output logic group_pushed,
    output logic [NumCells-1:0] busy
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned FillW = $clog2(Slots + 1);
  localparam int unsigned WordW = NumAntennas * $bits(chan_t);

  typedef struct packed {
    cell_t cell_id;
    logic [LayerCountW-1:0] layers;
    logic [SigmaW-1:0] sigma;
    logic signed [ScaleW-1:0] scale;
    logic first;
    logic last;
  } tag_t;

  // one word per layer of a group, a group per slot
  logic [SlotW-1:0] wr_slot_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [SlotW-1:0] read_slot_q;
  logic [FillW-1:0] count_q;
  tag_t tag_q[Slots];
  logic [LayerW-1:0] read_layer_q;
  logic read_en;
  logic [WordW-1:0] read_word;

  assign group_pushed = push && (push_layer == LayerW'(push_layers - 1'b1));
  assign groups = count_q;

  ykp_ram_2p #(
      .Depth(Slots * MaxLayers),
      .Width(WordW)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr({wr_slot_q, push_layer}),
      .wr_data(push_value),
      .rd_en(read_en),
      .rd_addr({read_slot_q, read_layer_q}),
      .rd_data(read_word)
  );

  always_ff @(posedge clk) begin
    if (push && push_layer == '0) begin
      tag_q[wr_slot_q] <= '{
          cell_id: push_cell,
          layers: push_layers,
          sigma: push_sigma,
          scale: push_scale,
          first: push_first,
          last: push_last
      };
    end
  end

  // the head group is read layer by layer into one of two output buffers, so that the next group
  // is read while the previous one waits at the output
  tag_t head_tag;
  logic assemble_q;
  logic target_q;
  logic [LayerCountW-1:0] layers_q;
  logic [1:0] answer_valid_q;
  logic [1:0][LayerW-1:0] answer_layer_q;
  logic [1:0] answer_final_q;
  logic [1:0] answer_target_q;
  logic start;
  logic drop;
  logic [1:0] buffer_valid_q;
  logic [1:0] buffer_fill_q;
  tag_t buffer_tag_q[2];
  chan_t [NumAntennas-1:0][MaxLayers-1:0] buffer_chan_q[2];
  logic fill_sel_q;
  logic out_sel_q;
  logic out_drop;
  logic out_pop;

  assign head_tag = tag_q[rd_slot_q];
  assign drop = (count_q != '0) && !assemble_q && abort[head_tag.cell_id];
  assign start = (count_q != '0) && !assemble_q && !abort[head_tag.cell_id] &&
      !buffer_valid_q[fill_sel_q] && !buffer_fill_q[fill_sel_q];
  assign read_en = assemble_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assemble_q <= 1'b0;
      answer_valid_q <= '0;
    end else begin
      answer_valid_q <= {answer_valid_q[0], read_en};
      if (start) begin
        assemble_q <= 1'b1;
      end else if (assemble_q && read_layer_q == LayerW'(layers_q - 1'b1)) begin
        assemble_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    answer_layer_q  <= {answer_layer_q[0], read_layer_q};
    answer_final_q  <= {answer_final_q[0], read_layer_q == LayerW'(layers_q - 1'b1)};
    answer_target_q <= {answer_target_q[0], target_q};
    if (start) begin
      read_layer_q <= '0;
      read_slot_q <= rd_slot_q;
      layers_q <= head_tag.layers;
      target_q <= fill_sel_q;
    end else if (assemble_q) begin
      read_layer_q <= read_layer_q + 1'b1;
    end
  end

  // the read slot is free once the group has started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      count_q   <= '0;
    end else begin
      if (group_pushed) wr_slot_q <= wr_slot_q + 1'b1;
      if (start || drop) rd_slot_q <= rd_slot_q + 1'b1;
      count_q <= count_q + FillW'(group_pushed) - FillW'(start || drop);
    end
  end

  // output buffers, filled and presented in turn
  assign out_pop  = chan.valid && chan.ready;
  assign out_drop = buffer_valid_q[out_sel_q] && abort[buffer_tag_q[out_sel_q].cell_id];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid_q <= '0;
      buffer_fill_q <= '0;
      fill_sel_q <= 1'b0;
      out_sel_q <= 1'b0;
    end else begin
      if (start) begin
        buffer_fill_q[fill_sel_q] <= 1'b1;
        fill_sel_q <= !fill_sel_q;
      end
      if (answer_valid_q[1] && answer_final_q[1]) begin
        buffer_fill_q[answer_target_q[1]]  <= 1'b0;
        buffer_valid_q[answer_target_q[1]] <= 1'b1;
      end
      if (out_pop || out_drop) begin
        buffer_valid_q[out_sel_q] <= 1'b0;
        out_sel_q <= !out_sel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      buffer_chan_q[fill_sel_q] <= '0;
      buffer_tag_q[fill_sel_q]  <= head_tag;
    end
    if (answer_valid_q[1]) begin
      for (int a = 0; a < NumAntennas; a++) begin
        buffer_chan_q[answer_target_q[1]][a][answer_layer_q[1]] <=
            read_word[a*$bits(chan_t)+:$bits(chan_t)];
      end
    end
  end

  logic unused_layers;
  assign unused_layers = ^{buffer_tag_q[0].layers, buffer_tag_q[1].layers};

  assign chan.valid = buffer_valid_q[out_sel_q] && !abort[buffer_tag_q[out_sel_q].cell_id];
  assign chan.chan = buffer_chan_q[out_sel_q];
  assign chan.sigma = buffer_tag_q[out_sel_q].sigma;
  assign chan.scale = buffer_tag_q[out_sel_q].scale;
  assign chan.first = buffer_tag_q[out_sel_q].first;
  assign chan.last = buffer_tag_q[out_sel_q].last;
  assign chan.cell_id = buffer_tag_q[out_sel_q].cell_id;

  // groups of each cell held
  logic [NumCells-1:0][FillW-1:0] cell_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_count_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        cell_count_q[c] <= cell_count_q[c] + FillW'(group_pushed && push_cell == cell_t'(c)) -
            FillW'((start || drop) && head_tag.cell_id == cell_t'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      busy[c] = cell_count_q[c] != '0;
      for (int b = 0; b < 2; b++) begin
        if ((buffer_valid_q[b] || buffer_fill_q[b]) && buffer_tag_q[b].cell_id == cell_t'(c)) begin
          busy[c] = 1'b1;
        end
      end
    end
  end

endmodule
