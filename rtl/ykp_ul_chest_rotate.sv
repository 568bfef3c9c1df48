module ykp_ul_chest_rotate
  import ykp_ul_pkg::*;
#(
    parameter int unsigned PW = 18,
    parameter int unsigned CorrW = 48
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic clear,

    input logic [LayerCountW-1:0] layers,
    input logic signed [MaxLayers-1:0][AngleW-1:0] theta,

    input logic in_valid,
    input logic [1:0] in_pass,
    input logic [ScW-1:0] in_group,
    input logic [LayerW-1:0] in_layer,
    input logic in_last,
    input logic signed [NumAntennas-1:0][1:0][PW-1:0] in_value,

    output logic out_valid,
    output logic [ScW-1:0] out_group,
    output logic [LayerW-1:0] out_layer,
    output logic out_last,
    output logic signed [NumAntennas-1:0][1:0][PW-1:0] out_value,

    output logic signed [MaxLayers-1:0][1:0][CorrW-1:0] corr,
    output logic corr_done,
    output logic busy
);

  localparam int unsigned Stages = 8;
  localparam int unsigned ProductW = 2 * PW;
  localparam int unsigned IndexW = 12;
  localparam int unsigned TableW = 15;

  typedef struct packed {
    logic correlate;
    logic use_previous;
    logic [ScW-1:0] group;
    logic [LayerW-1:0] layer;
    logic last;
  } tag_t;

  logic [Stages-1:0] valid_q;
  tag_t [Stages-1:0] tag_q;
  tag_t in_tag;

  assign in_tag = '{
          correlate: in_pass == 2'd1,
          use_previous: in_group != '0,
          group: in_group,
          layer: in_layer,
          last: in_last
      };

  always_ff @(posedge clk) begin
    if (!rst_n || kill) valid_q <= '0;
    else valid_q <= {valid_q[Stages-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[Stages-2:0], in_tag};
  end

  // phase of group g and layer l is -g theta
  logic [MaxLayers-1:0][AngleW-1:0] phase_q;
  logic [AngleW-1:0] phase_now;
  logic [IndexW-1:0] index_q;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] previous_q[MaxLayers];
  logic signed [NumAntennas-1:0][1:0][PW-1:0] other_q;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] value_q[3];

  assign phase_now = (in_group == '0) ? '0 : phase_q[in_layer];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      phase_q[in_layer] <= phase_now - theta[in_layer];
      previous_q[in_layer] <= in_value;
      index_q <= IndexW'((phase_now + AngleW'(1 << 11)) >> 12);
      for (int a = 0; a < NumAntennas; a++) begin
        other_q[a][0] <= previous_q[in_layer][a][0];
        other_q[a][1] <= -previous_q[in_layer][a][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    value_q[0] <= in_value;
    value_q[1] <= value_q[0];
    value_q[2] <= value_q[1];
  end

  // phasor from the quarter-wave table
  logic [IndexW-1:0] cos_position;
  logic [10:0] sin_index_q;
  logic [10:0] cos_index_q;
  logic [1:0] sin_negate_q;
  logic [1:0] cos_negate_q;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] other_d[2];
  logic [TableW-1:0] sin_value;
  logic [TableW-1:0] cos_value;

  assign cos_position = index_q + IndexW'(1024);

  function automatic logic [10:0] fold_index(input logic [10:0] position);
    if (position[10]) return 11'd1024 - {1'b0, position[9:0]};
    return {1'b0, position[9:0]};
  endfunction

  always_ff @(posedge clk) begin
    sin_index_q  <= fold_index(index_q[10:0]);
    cos_index_q  <= fold_index(cos_position[10:0]);
    sin_negate_q <= {sin_negate_q[0], index_q[11]};
    cos_negate_q <= {cos_negate_q[0], cos_position[11]};
    other_d[0]   <= other_q;
    other_d[1]   <= other_d[0];
  end

  ykp_ul_ref_sine u_sine (
      .clk  (clk),
      .index(sin_index_q),
      .value(sin_value)
  );

  ykp_ul_ref_sine u_cosine (
      .clk  (clk),
      .index(cos_index_q),
      .value(cos_value)
  );

  function automatic logic signed [PW-1:0] signed_value(input logic [TableW-1:0] magnitude,
                                                        input logic negate);
    logic signed [PW-1:0] wide;
    wide = $signed({{(PW - TableW) {1'b0}}, magnitude});
    return negate ? -wide : wide;
  endfunction

  // complex products, four antennas
  logic signed [NumAntennas-1:0][1:0][PW-1:0] operand;
  logic signed [NumAntennas-1:0][3:0][ProductW-1:0] product;

  always_comb begin
    for (int a = 0; a < NumAntennas; a++) begin
      if (tag_q[2].correlate) begin
        operand[a] = other_d[1][a];
      end else begin
        operand[a][0] = signed_value(cos_value, cos_negate_q[1]);
        operand[a][1] = signed_value(sin_value, sin_negate_q[1]);
      end
    end
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_cmul
    for (genvar p = 0; p < 4; p++) begin : g_part
      ykp_fe_mult #(
          .AW(PW),
          .BW(PW),
          .Stages(3)
      ) u_mult (
          .clk(clk),
          .a(value_q[2][a][p>>1]),
          .b(operand[a][p&1]),
          .product(product[a][p])
      );
    end
  end

  // products: 0 = a_i b_i, 1 = a_i b_q, 2 = a_q b_i, 3 = a_q b_q
  logic signed [NumAntennas-1:0][1:0][ProductW:0] sum;

  always_comb begin
    for (int a = 0; a < NumAntennas; a++) begin
      sum[a][0] = (ProductW + 1)'($signed(product[a][0])) - (ProductW + 1)'($signed(product[a][3]));
      sum[a][1] = (ProductW + 1)'($signed(product[a][1])) + (ProductW + 1)'($signed(product[a][2]));
    end
  end

  // slope-free value
  always_ff @(posedge clk) begin
    if (!rst_n || kill) out_valid <= 1'b0;
    else out_valid <= valid_q[5] && !tag_q[5].correlate;
  end

  always_ff @(posedge clk) begin
    out_group <= tag_q[5].group;
    out_layer <= tag_q[5].layer;
    out_last  <= tag_q[5].last;
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        out_value[a][c] <= PW'(($signed(sum[a][c]) + (ProductW + 1)'(1 << 13)) >>> 14);
      end
    end
  end

  // correlation of neighbouring groups, summed over antennas in a stage of its own
  logic signed [NumAntennas-1:0][1:0][ProductW:0] sum_q;
  logic signed [1:0][ProductW+2:0] antenna_sum_q;
  logic [MaxLayers-1:0] hot_q;

  always_ff @(posedge clk) begin
    sum_q <= sum;
    for (int c = 0; c < 2; c++) begin
      antenna_sum_q[c] <= (ProductW + 3)'($signed(sum_q[0][c])) +
          (ProductW + 3)'($signed(sum_q[1][c])) + (ProductW + 3)'($signed(sum_q[2][c])) +
          (ProductW + 3)'($signed(sum_q[3][c]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      hot_q <= '0;
    end else begin
      for (int l = 0; l < MaxLayers; l++) begin
        hot_q[l] <= valid_q[6] && tag_q[6].correlate && tag_q[6].use_previous &&
            tag_q[6].layer == LayerW'(l);
      end
    end
  end

  // every layer has its own 48-bit sums, split at bit 24 with the carry taken one cycle later
  localparam int unsigned HalfW = CorrW / 2;
  logic signed [MaxLayers-1:0][1:0][HalfW-1:0] corr_low_q;
  logic signed [MaxLayers-1:0][1:0][HalfW-1:0] corr_high_q;
  logic [MaxLayers-1:0][1:0] carry_q;
  logic signed [1:0][HalfW-1:0] upper_q;
  logic [MaxLayers-1:0] add_q;
  logic last_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) upper_q[c] <= HalfW'($signed(antenna_sum_q[c]) >>> HalfW);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || kill) begin
      corr_low_q <= '0;
      corr_high_q <= '0;
      add_q <= '0;
      carry_q <= '0;
    end else begin
      add_q <= hot_q;
      for (int l = 0; l < MaxLayers; l++) begin
        for (int c = 0; c < 2; c++) begin
          if (hot_q[l]) begin
            {carry_q[l][c], corr_low_q[l][c]} <= {1'b0, corr_low_q[l][c]} +
                {1'b0, antenna_sum_q[c][HalfW-1:0]};
          end
          if (add_q[l]) begin
            corr_high_q[l][c] <= corr_high_q[l][c] + upper_q[c] + HalfW'(carry_q[l][c]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      for (int c = 0; c < 2; c++) corr[l][c] = {corr_high_q[l][c], corr_low_q[l][c]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      last_q <= 1'b0;
      corr_done <= 1'b0;
    end else begin
      last_q <= valid_q[7] && tag_q[7].correlate && tag_q[7].last;
      corr_done <= last_q;
    end
  end

  logic unused_layers;
  assign unused_layers = ^layers;

  assign busy = (valid_q != '0) || out_valid || last_q || corr_done;

endmodule
