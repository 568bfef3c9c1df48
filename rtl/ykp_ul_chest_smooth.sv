module ykp_ul_chest_smooth
  import ykp_ul_pkg::*;
  import ykp_ul_chest_tables_pkg::*;
#(
    parameter int unsigned PW = 18
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    input logic [LayerCountW-1:0] layers,
    input logic [SmoothW-1:0] smooth,
    input logic [ScW-1:0] last_group,
    input logic wide,
    input logic final_pass,

    input logic in_valid,
    input logic [ScW-1:0] in_group,
    input logic [LayerW-1:0] in_layer,
    input logic in_last,
    input logic signed [NumAntennas-1:0][1:0][PW-1:0] in_value,

    output logic out_valid,
    output logic [ScW-1:0] out_group,
    output logic [LayerW-1:0] out_layer,
    output logic [3:0] out_count,
    output logic [1:0] out_neighbours,
    output logic out_last,
    output logic signed [NumAntennas-1:0][1:0][PW-1:0] out_smooth,
    output logic signed [NumAntennas-1:0][1:0][PW-1:0] out_centre,
    output logic busy
);

  localparam int unsigned SumW = 22;
  localparam int unsigned RecipW = 17;
  localparam int unsigned ProductW = SumW + RecipW;
  localparam int unsigned Depth = 64;
  localparam int unsigned WordW = NumAntennas * 2 * PW;
  localparam int unsigned Stages = 9;

  typedef struct packed {
    logic has_value;
    logic subtract;
    logic emit;
    logic reset_sum;
    logic [ScW-1:0] group;
    logic [LayerW-1:0] layer;
    logic [3:0] count;
    logic [1:0] neighbours;
    logic last;
  } tag_t;

  logic [3:0] half;
  assign half = (smooth - 4'd1) >> 1;

  // flush of the window after the last group
  logic flush_q;
  logic [ScW-1:0] flush_time_q;
  logic [LayerW-1:0] flush_layer_q;
  logic [ScW-1:0] flush_end;

  assign flush_end = last_group + ScW'(half);

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      flush_q <= 1'b0;
    end else if (in_valid && in_last) begin
      flush_q <= 1'b1;
      flush_time_q <= last_group + 1'b1;
      flush_layer_q <= '0;
    end else if (flush_q) begin
      if (flush_layer_q == LayerW'(layers - 1'b1)) begin
        flush_layer_q <= '0;
        flush_time_q  <= flush_time_q + 1'b1;
        if (flush_time_q == flush_end) flush_q <= 1'b0;
      end else begin
        flush_layer_q <= flush_layer_q + 1'b1;
      end
    end
  end

  // window of the group leaving: lo = max(0, g - h), hi = min(last, g + h)
  logic step_valid;
  logic [ScW-1:0] step_time;
  logic [LayerW-1:0] step_layer;
  logic [ScW-1:0] centre_group;
  logic [ScW-1:0] low;
  logic [ScW-1:0] high;
  tag_t step_tag;

  assign step_valid = in_valid || flush_q;
  assign step_time = in_valid ? in_group : flush_time_q;
  assign step_layer = in_valid ? in_layer : flush_layer_q;
  assign centre_group = step_time - ScW'(half);
  assign low = (centre_group >= ScW'(half)) ? centre_group - ScW'(half) : '0;
  assign high = (step_time <= last_group) ? step_time : last_group;

  always_comb begin
    step_tag.has_value = in_valid;
    step_tag.subtract = step_time >= ScW'(smooth);
    step_tag.emit = step_time >= ScW'(half);
    step_tag.reset_sum = step_time == '0;
    step_tag.group = centre_group;
    step_tag.layer = step_layer;
    step_tag.count = 4'(high - low + 1'b1);
    step_tag.neighbours = 2'(centre_group != '0) + 2'(centre_group != last_group);
    step_tag.last = (centre_group == last_group) && (step_layer == LayerW'(layers - 1'b1));
  end

  logic [Stages-1:0] valid_q;
  tag_t [Stages-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], step_valid};
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Stages-2:0], step_tag};
  end

  // history of the last 16 groups of every layer
  logic [WordW-1:0] oldest_word;
  logic [WordW-1:0] centre_word;
  logic [3:0] oldest_slot;

  assign oldest_slot = step_time[3:0] - smooth;

  ykp_ram_2p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_oldest (
      .clk(clk),
      .wr_en(in_valid),
      .wr_addr({in_group[3:0], in_layer}),
      .wr_data(in_value),
      .rd_en(step_valid),
      .rd_addr({oldest_slot, step_layer}),
      .rd_data(oldest_word)
  );

  ykp_ram_2p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_centre (
      .clk(clk),
      .wr_en(in_valid),
      .wr_addr({in_group[3:0], in_layer}),
      .wr_data(in_value),
      .rd_en(valid_q[4]),
      .rd_addr({tag_q[4].group[3:0], tag_q[4].layer}),
      .rd_data(centre_word)
  );

  logic signed [NumAntennas-1:0][1:0][PW-1:0] value_q[2];
  logic signed [NumAntennas-1:0][1:0][PW-1:0] oldest;

  assign oldest = oldest_word;

  always_ff @(posedge clk) begin
    value_q[0] <= in_value;
    value_q[1] <= value_q[0];
  end

  // running sums per layer
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] sum_q;
  logic signed [NumAntennas-1:0][1:0][SumW-1:0] sum_now;
  logic signed [NumAntennas-1:0][1:0][SumW-1:0] sum_out_q;

  always_comb begin
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [SumW-1:0] total;
        total = tag_q[1].reset_sum ? '0 : sum_q[tag_q[1].layer][a][c];
        if (tag_q[1].has_value) total = total + SumW'($signed(value_q[1][a][c]));
        if (tag_q[1].subtract) total = total - SumW'($signed(oldest[a][c]));
        sum_now[a][c] = total;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      sum_q[tag_q[1].layer] <= sum_now;
      sum_out_q <= sum_now;
    end
  end

  // division by the count as a reciprocal
  logic [15:0] recip;
  logic signed [NumAntennas-1:0][1:0][ProductW-1:0] product;

  assign recip = final_pass ? recip_scaled(wide, tag_q[2].count) : recip_plain(tag_q[2].count);

  for (genvar a = 0; a < NumAntennas; a++) begin : g_scale
    for (genvar c = 0; c < 2; c++) begin : g_part
      ykp_fe_mult #(
          .AW(SumW),
          .BW(RecipW),
          .Stages(3)
      ) u_mult (
          .clk(clk),
          .a(sum_out_q[a][c]),
          .b($signed({1'b0, recip})),
          .product(product[a][c])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) out_valid <= 1'b0;
    else out_valid <= valid_q[5] && tag_q[5].emit;
  end

  always_ff @(posedge clk) begin
    out_group <= tag_q[5].group;
    out_layer <= tag_q[5].layer;
    out_count <= tag_q[5].count;
    out_neighbours <= tag_q[5].neighbours;
    out_last <= tag_q[5].last;
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        out_smooth[a][c] <= PW'(($signed(product[a][c]) + ProductW'(1 << 14)) >>> 15);
      end
    end
  end

  assign out_centre = centre_word;

  logic unused_tags;
  assign unused_tags = ^{tag_q[Stages-1], tag_q[Stages-2], tag_q[Stages-3], valid_q[Stages-1:6]};

  assign busy = (valid_q != '0) || flush_q || out_valid;

endmodule
