module ykp_ul_chest_stats
  import ykp_ul_pkg::*;
  import ykp_ul_chest_tables_pkg::*;
#(
    parameter int unsigned PW = 18
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic clear,

    input logic [2:0] spacing,
    input logic [LayerCountW-1:0] layers,
    input logic [ScW-1:0] groups,
    input logic [NoiseW-1:0] noise_floor,

    input logic in_valid,
    input logic [LayerW-1:0] in_layer,
    input logic [3:0] in_count,
    input logic [1:0] in_neighbours,
    input logic in_last,
    input logic signed [NumAntennas-1:0][1:0][PW-1:0] in_smooth,
    input logic signed [NumAntennas-1:0][1:0][PW-1:0] in_centre,

    output logic done,
    output logic soon,
    output logic [NoiseW-1:0] noise,
    output logic [MaxLayers-1:0][PowerW-1:0] power,
    output logic signed [ScaleW-1:0] scale,
    output logic [SigmaW-1:0] sigma,
    output logic busy
);

  localparam int unsigned EW = PW + 1;
  localparam int unsigned NoiseSumW = 56;
  localparam int unsigned PowerSumW = 48;
  localparam int unsigned WeightSumW = 28;
  localparam int unsigned QuotW = 40;
  localparam int unsigned NoiseNumW = NoiseSumW + 20;
  localparam int unsigned NoiseDenW = WeightSumW + 3;
  localparam int unsigned PowerNumW = PowerSumW + 10;
  localparam int unsigned PowerDenW = 18;

  // residual and smoothed values registered ahead of the squares
  localparam int unsigned Stages = 6;
  localparam int unsigned SquareStage = 4;

  logic signed [NumAntennas-1:0][1:0][  EW-1:0] residual_q;
  logic signed [NumAntennas-1:0][1:0][  PW-1:0] smooth_q;
  logic signed [NumAntennas-1:0][1:0][2*EW-1:0] residual_square;
  logic signed [NumAntennas-1:0][1:0][2*PW-1:0] smooth_square;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        residual_q[a][c] <= EW'($signed(in_centre[a][c])) - EW'($signed(in_smooth[a][c]));
      end
    end
    smooth_q <= in_smooth;
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_square
    for (genvar c = 0; c < 2; c++) begin : g_part
      ykp_fe_mult #(
          .AW(EW),
          .BW(EW),
          .Stages(3)
      ) u_residual (
          .clk(clk),
          .a(residual_q[a][c]),
          .b(residual_q[a][c]),
          .product(residual_square[a][c])
      );
      ykp_fe_mult #(
          .AW(PW),
          .BW(PW),
          .Stages(3)
      ) u_smooth (
          .clk(clk),
          .a(smooth_q[a][c]),
          .b(smooth_q[a][c]),
          .product(smooth_square[a][c])
      );
    end
  end

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;
  logic [Stages-1:0][LayerW-1:0] layer_q;
  logic [MaxLayers-1:0] layer_hot_q;
  logic [16:0] weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
      last_q  <= {last_q[Stages-2:0], in_valid && in_last};
    end
  end

  always_ff @(posedge clk) begin
    layer_q <= {layer_q[Stages-2:0], in_layer};
    for (int l = 0; l < MaxLayers; l++) begin
      layer_hot_q[l] <= valid_q[SquareStage-1] && layer_q[SquareStage-1] == LayerW'(l);
    end
  end

  // sums of the squares over antennas, then accumulation
  logic [2*EW+2:0] residual_total;
  logic [2*PW+2:0] smooth_total;
  logic [2*EW+2:0] residual_total_q;
  logic [2*PW+2:0] smooth_total_q;
  logic [WeightSumW-1:0] weight_sum_q;

  always_comb begin
    residual_total = '0;
    smooth_total   = '0;
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        residual_total = residual_total + (2 * EW + 3)'($unsigned(residual_square[a][c]));
        smooth_total   = smooth_total + (2 * PW + 3)'($unsigned(smooth_square[a][c]));
      end
    end
  end

  always_ff @(posedge clk) begin
    residual_total_q <= residual_total;
    smooth_total_q <= smooth_total;
    weight_q <= noise_weight(spacing, in_count, in_neighbours);
  end

  // the sums are split in halves, the upper half taking the carry a cycle later
  localparam int unsigned NoiseHalfW = NoiseSumW / 2;
  localparam int unsigned PowerHalfW = PowerSumW / 2;

  logic [NoiseHalfW-1:0] noise_low_q;
  logic [NoiseHalfW-1:0] noise_high_q;
  logic [NoiseHalfW-1:0] noise_upper_q;
  logic noise_carry_q;
  logic noise_add_q;
  logic [MaxLayers-1:0][PowerHalfW-1:0] power_low_q;
  logic [MaxLayers-1:0][PowerHalfW-1:0] power_high_q;
  logic [PowerHalfW-1:0] power_upper_q;
  logic [MaxLayers-1:0] power_carry_q;
  logic [MaxLayers-1:0] power_add_q;
  logic [NoiseSumW-1:0] noise_sum;
  logic [MaxLayers-1:0][PowerSumW-1:0] power_sum;

  always_ff @(posedge clk) begin
    noise_upper_q <= NoiseHalfW'(residual_total_q >> NoiseHalfW);
    power_upper_q <= PowerHalfW'(smooth_total_q >> PowerHalfW);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || kill) begin
      noise_low_q   <= '0;
      noise_high_q  <= '0;
      noise_carry_q <= 1'b0;
      noise_add_q   <= 1'b0;
      power_low_q   <= '0;
      power_high_q  <= '0;
      power_carry_q <= '0;
      power_add_q   <= '0;
      weight_sum_q  <= '0;
    end else begin
      if (valid_q[0] && layer_q[0] == '0) weight_sum_q <= weight_sum_q + WeightSumW'(weight_q);
      noise_add_q <= valid_q[SquareStage];
      if (valid_q[SquareStage]) begin
        {noise_carry_q, noise_low_q} <= {1'b0, noise_low_q} +
            {1'b0, residual_total_q[NoiseHalfW-1:0]};
      end
      if (noise_add_q) noise_high_q <= noise_high_q + noise_upper_q + NoiseHalfW'(noise_carry_q);
      power_add_q <= layer_hot_q;
      for (int l = 0; l < MaxLayers; l++) begin
        if (layer_hot_q[l]) begin
          {power_carry_q[l], power_low_q[l]} <= {1'b0, power_low_q[l]} +
              {1'b0, smooth_total_q[PowerHalfW-1:0]};
        end
        if (power_add_q[l]) begin
          power_high_q[l] <= power_high_q[l] + power_upper_q + PowerHalfW'(power_carry_q[l]);
        end
      end
    end
  end

  always_comb begin
    noise_sum = {noise_high_q, noise_low_q};
    for (int l = 0; l < MaxLayers; l++) power_sum[l] = {power_high_q[l], power_low_q[l]};
  end

  // divisions; the denominators settle while the last squares drain
  logic divide_q;
  logic [4:0] div_done;
  logic [QuotW-1:0] noise_quot;
  logic [MaxLayers-1:0][QuotW-1:0] power_quot;
  logic [NoiseDenW-1:0] noise_den_q;
  logic [PowerDenW-1:0] power_den_q;
  logic [NoiseDenW+1:0] noise_den3_q;
  logic [PowerDenW+1:0] power_den3_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) divide_q <= 1'b0;
    else divide_q <= last_q[Stages-1];
  end

  always_ff @(posedge clk) begin
    noise_den_q <= '0;
    for (int l = 1; l <= MaxLayers; l++) begin
      if (layers == LayerCountW'(l)) noise_den_q <= NoiseDenW'(weight_sum_q) * NoiseDenW'(l);
    end
    power_den_q <= ((spacing == 3'd3) || (spacing == 3'd6)) ?
        PowerDenW'(groups) * PowerDenW'(81) : PowerDenW'(groups) << 6;
    noise_den3_q <= (NoiseDenW + 2)'(noise_den_q) + ((NoiseDenW + 2)'(noise_den_q) << 1);
    power_den3_q <= (PowerDenW + 2)'(power_den_q) + ((PowerDenW + 2)'(power_den_q) << 1);
  end

  ykp_ul_chest_div #(
      .NumW (NoiseNumW),
      .DenW (NoiseDenW),
      .QuotW(QuotW)
  ) u_noise_div (
      .clk(clk),
      .rst_n(rst_n && !kill),
      .start(divide_q),
      .numerator({noise_sum, 20'd0}),
      .denominator(noise_den_q),
      .denominator3(noise_den3_q),
      .done(div_done[4]),
      .quotient(noise_quot)
  );

  for (genvar l = 0; l < MaxLayers; l++) begin : g_power_div
    ykp_ul_chest_div #(
        .NumW (PowerNumW),
        .DenW (PowerDenW),
        .QuotW(QuotW)
    ) u_power_div (
        .clk(clk),
        .rst_n(rst_n && !kill),
        .start(divide_q),
        .numerator({power_sum[l], 10'd0}),
        .denominator(power_den_q),
        .denominator3(power_den3_q),
        .done(div_done[l]),
        .quotient(power_quot[l])
    );
  end

  // cycles left until done, which a saturated division can only shorten
  localparam int unsigned DoneDelay = QuotW / 2 + 5;
  localparam int unsigned SoonLead = 16;

  logic [4:0] until_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      until_done_q <= '0;
    end else if (divide_q) begin
      until_done_q <= 5'(DoneDelay);
    end else if (until_done_q != '0) begin
      until_done_q <= until_done_q - 1'b1;
    end
  end

  assign soon = (until_done_q != '0) && (until_done_q <= 5'(SoonLead));

  // the dividers start together; a saturated one finishes early, so each result is held
  logic [4:0] have_q;
  logic [QuotW-1:0] noise_hold_q;
  logic [MaxLayers-1:0][QuotW-1:0] power_hold_q;
  logic finish_q;
  logic busy_div_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill || divide_q) begin
      have_q <= '0;
    end else begin
      have_q <= have_q | div_done;
    end
  end

  always_ff @(posedge clk) begin
    if (div_done[4]) noise_hold_q <= noise_quot;
    for (int l = 0; l < MaxLayers; l++) begin
      if (div_done[l]) power_hold_q[l] <= (LayerCountW'(l) < layers) ? power_quot[l] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) finish_q <= 1'b0;
    else finish_q <= (have_q == '1) && !finish_q && !done && busy_div_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) busy_div_q <= 1'b0;
    else if (divide_q) busy_div_q <= 1'b1;
    else if (finish_q) busy_div_q <= 1'b0;
  end

  // floor, scale and sigma, over three cycles
  function automatic logic [5:0] bit_length(input logic [QuotW-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int b = 0; b < QuotW; b++) begin
      if (value[b]) length = 6'(b + 1);
    end
    return length;
  endfunction

  function automatic logic [5:0] longer(input logic [5:0] a, input logic [5:0] b);
    return (a > b) ? a : b;
  endfunction

  // the bit length of the largest value is the largest bit length, and the scale follows the
  // noise where it exceeds every layer, so that sigma stays below saturation
  logic [QuotW-1:0] floored_q;
  logic [5:0] peak_length_q;
  logic [1:0] step_q;
  logic signed [ScaleW-1:0] scale_q;
  logic [MaxLayers-1:0][5:0] power_length;
  logic [5:0] noise_length;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) step_q <= '0;
    else step_q <= {step_q[0], finish_q};
  end

  always_comb begin
    noise_length = longer(bit_length(noise_hold_q), bit_length(QuotW'(noise_floor)));
    for (int l = 0; l < MaxLayers; l++) power_length[l] = bit_length(power_hold_q[l]);
  end

  always_ff @(posedge clk) begin
    if (finish_q) begin
      floored_q <= (noise_hold_q > QuotW'(noise_floor)) ? noise_hold_q : QuotW'(noise_floor);
      peak_length_q <= longer(
          longer(
              noise_length, longer(power_length[0], power_length[1])
          ),
          longer(
              power_length[2], power_length[3])
      );
    end
  end

  // sigma is shifted in the first cycle and rounded and saturated in the second
  logic signed [ScaleW-1:0] scale_now;
  logic signed [ScaleW:0] exponent;
  logic right_q;
  logic [QuotW-1:0] shifted_q;
  logic over_q;

  assign scale_now = ScaleW'(($signed({1'b0, peak_length_q}) - 7'sd31) >>> 1);
  assign exponent  = (ScaleW + 1)'(8) + ((ScaleW + 1)'(scale_now) <<< 1);

  always_ff @(posedge clk) begin
    if (step_q[0]) begin
      logic [QuotW+24:0] wide;
      scale_q <= scale_now;
      right_q <= exponent > 0;
      if (exponent > 0) begin
        shifted_q <= floored_q >> (exponent - 1);
        over_q <= 1'b0;
      end else begin
        wide = (QuotW + 25)'(floored_q) << (-exponent);
        shifted_q <= QuotW'(wide[SigmaW-1:0]);
        over_q <= wide[QuotW+24:SigmaW] != '0;
      end
    end
  end

  function automatic logic [SigmaW-1:0] to_sigma(input logic [QuotW-1:0] value, input logic right,
                                                 input logic over);
    logic [QuotW:0] rounded;
    if (right) begin
      rounded = ({1'b0, value} + (QuotW + 1)'(1)) >> 1;
      if (rounded > (QuotW + 1)'({SigmaW{1'b1}})) return '1;
      return SigmaW'(rounded);
    end
    if (over) return '1;
    return SigmaW'(value);
  endfunction

  function automatic logic [NoiseW-1:0] clamp32(input logic [QuotW-1:0] value);
    if (value > QuotW'({NoiseW{1'b1}})) return '1;
    return NoiseW'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || kill) done <= 1'b0;
    else done <= step_q[1];
  end

  always_ff @(posedge clk) begin
    if (step_q[1]) begin
      noise <= clamp32(floored_q);
      for (int l = 0; l < MaxLayers; l++) power[l] <= clamp32(power_hold_q[l]);
      scale <= scale_q;
      sigma <= to_sigma(shifted_q, right_q, over_q);
    end
  end

  assign busy = (valid_q != '0) || divide_q || busy_div_q || finish_q || (step_q != '0) || done;

endmodule
