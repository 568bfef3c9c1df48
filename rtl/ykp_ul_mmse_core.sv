module ykp_ul_mmse_core
  import ykp_ul_pkg::*;
#(
    parameter int unsigned GainFracW = 22,
    parameter int unsigned GainSumW  = 34
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // one group
    input  logic                                           start,
    input  chan_t       [NumAntennas-1:0][  MaxLayers-1:0] chan,
    input  logic        [     SigmaW-1:0]                  sigma,
    input  logic signed [     ScaleW-1:0]                  scale,
    input  logic        [LayerCountW-1:0]                  layers,
    output logic                                           idle,
    output logic                                           done,
    output weight_t     [  MaxLayers-1:0][NumAntennas-1:0] weight,
    output logic signed [ WeightExpW-1:0]                  exponent,
    output logic        [  MaxLayers-1:0][    GainFracW:0] gain,

    // mean of an item's gains
    input  logic                               mean_start,
    input  logic [MaxLayers-1:0][GainSumW-1:0] mean_sum,
    input  logic [      ScW-1:0]               mean_count,
    output logic [MaxLayers-1:0][   GainW-1:0] mean
);

  localparam int unsigned WordW = 24;
  localparam int unsigned ProdW = 2 * WordW;
  localparam int unsigned GramW = 36;
  localparam int unsigned AccW = ProdW + 12;
  localparam int unsigned Lanes = 4;
  localparam int unsigned MultLat = 3;
  localparam int unsigned LowFrac = 16;

  typedef struct packed {
    logic signed [WordW-1:0] q;
    logic signed [WordW-1:0] i;
  } cword_t;

  typedef struct packed {
    logic signed [GramW-1:0] q;
    logic signed [GramW-1:0] i;
  } gram_t;

  typedef struct packed {
    logic signed [AccW-1:0] q;
    logic signed [AccW-1:0] i;
  } acc_t;

  typedef enum logic [4:0] {
    Idle,
    Gram,
    Norm,
    Column,
    Seed,
    SeedLoad,
    NewtonT,
    NewtonY,
    Lower,
    Forward,
    Scale,
    Back,
    Gain,
    Expo,
    Finish,
    MeanSeed,
    MeanLoad,
    MeanT,
    MeanY,
    MeanMul
  } phase_e;

  function automatic logic signed [AccW-1:0] rnd(input logic signed [AccW-1:0] value,
                                                 input int shift);
    logic signed [AccW-1:0] bias;
    if (shift <= 0) return value <<< (-shift);
    bias = AccW'(1) <<< (shift - 1);
    return (value + bias) >>> shift;
  endfunction

  function automatic logic signed [WordW-1:0] sat24(input logic signed [AccW-1:0] value);
    if (value > AccW'((1 << (WordW - 1)) - 1)) return WordW'((1 << (WordW - 1)) - 1);
    if (value < -AccW'(1 << (WordW - 1))) return WordW'(-(1 << (WordW - 1)));
    return WordW'(value);
  endfunction

  // bits of the magnitude, ones' complement for negative values
  function automatic int bits_of(input logic signed [GramW-1:0] value);
    logic [GramW-1:0] magnitude;
    magnitude = value[GramW-1] ? ~value : value;
    bits_of   = 0;
    for (int b = 0; b < GramW; b++) if (magnitude[b]) bits_of = b + 1;
  endfunction

  // lanes of complex multipliers
  cword_t lane_a[Lanes];
  cword_t lane_b[Lanes];
  logic lane_conj;
  logic issue;
  logic signed [ProdW-1:0] prod_ii[Lanes];
  logic signed [ProdW-1:0] prod_qq[Lanes];
  logic signed [ProdW-1:0] prod_iq[Lanes];
  logic signed [ProdW-1:0] prod_qi[Lanes];

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    ykp_fe_mult #(
        .AW(WordW),
        .BW(WordW),
        .Stages(3)
    ) u_ii (
        .clk(clk),
        .a(lane_a[k].i),
        .b(lane_b[k].i),
        .product(prod_ii[k])
    );
    ykp_fe_mult #(
        .AW(WordW),
        .BW(WordW),
        .Stages(3)
    ) u_qq (
        .clk(clk),
        .a(lane_a[k].q),
        .b(lane_b[k].q),
        .product(prod_qq[k])
    );
    ykp_fe_mult #(
        .AW(WordW),
        .BW(WordW),
        .Stages(3)
    ) u_iq (
        .clk(clk),
        .a(lane_a[k].i),
        .b(lane_b[k].q),
        .product(prod_iq[k])
    );
    ykp_fe_mult #(
        .AW(WordW),
        .BW(WordW),
        .Stages(3)
    ) u_qi (
        .clk(clk),
        .a(lane_a[k].q),
        .b(lane_b[k].i),
        .product(prod_qi[k])
    );
  end

  // a result arrives three cycles after its issue
  logic [MultLat-1:0] tag_valid_q;
  logic [MultLat-1:0] tag_conj_q;
  acc_t result[Lanes];
  logic result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) tag_valid_q <= '0;
    else tag_valid_q <= {tag_valid_q[MultLat-2:0], issue};
    tag_conj_q <= {tag_conj_q[MultLat-2:0], lane_conj};
  end

  assign result_valid = tag_valid_q[MultLat-1];

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      if (tag_conj_q[MultLat-1]) begin
        result[k].i = AccW'(prod_ii[k]) + AccW'(prod_qq[k]);
        result[k].q = AccW'(prod_qi[k]) - AccW'(prod_iq[k]);
      end else begin
        result[k].i = AccW'(prod_ii[k]) - AccW'(prod_qq[k]);
        result[k].q = AccW'(prod_iq[k]) + AccW'(prod_qi[k]);
      end
    end
  end

  // state of the group in work
  phase_e phase_q;
  logic [1:0] row_q;
  logic [1:0] col_q;
  logic [1:0] term_q;
  logic [1:0] iss_row_q;
  logic [1:0] iss_col_q;
  logic iss_done_q;
  logic newton_q;
  logic [LayerCountW-1:0] layers_q;
  logic signed [ScaleW-1:0] scale_q;
  logic [SigmaW-1:0] sigma_q;
  chan_t h_q[NumAntennas][MaxLayers];
  gram_t gram_q[MaxLayers][MaxLayers];
  logic signed [5:0] e_q[MaxLayers];
  cword_t ap_q[MaxLayers][MaxLayers];
  cword_t hp_q[NumAntennas][MaxLayers];
  cword_t num_q[MaxLayers][MaxLayers];
  cword_t low_q[MaxLayers][MaxLayers];
  logic signed [WordW-1:0] dia_q[MaxLayers];
  logic [4:0] shift_q[MaxLayers];
  logic signed [WordW-1:0] rec_q[MaxLayers];
  logic signed [WordW-1:0] rd_q;
  logic signed [WordW-1:0] ry_q;
  logic signed [WordW-1:0] ru_q;
  cword_t sub_q[MaxLayers][NumAntennas];
  acc_t acc_q[NumAntennas];
  logic [3:0] z_q;
  logic [GainFracW:0] gain_q[MaxLayers];
  logic [4:0] mean_b_q;
  weight_t weight_q[MaxLayers][NumAntennas];
  logic signed [WeightExpW-1:0] exponent_q;
  logic [GainW-1:0] mean_q[MaxLayers];

  logic [1:0] last_layer;
  logic [1:0] lane_mask_col;

  assign last_layer = 2'(layers_q - 1'b1);
  assign idle = phase_q == Idle;
  assign done = phase_q == Finish;

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      gain[l] = gain_q[l];
      mean[l] = mean_q[l];
      for (int a = 0; a < NumAntennas; a++) weight[l][a] = weight_q[l][a];
    end
  end
  assign exponent = exponent_q;

  // seed of the reciprocal
  logic [22:0] seed_value;

  ykp_ul_mmse_seed u_seed (
      .index(rd_q[20:15]),
      .value(seed_value)
  );

  // operands of the next op; independent ops of a phase issue back to back
  always_comb begin
    issue = 1'b0;
    lane_conj = 1'b0;
    for (int k = 0; k < Lanes; k++) begin
      lane_a[k] = '0;
      lane_b[k] = '0;
    end
    unique case (phase_q)
      Gram: begin
        issue = !iss_done_q;
        lane_conj = 1'b1;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k].i = WordW'(h_q[k][iss_col_q].i);
          lane_a[k].q = WordW'(h_q[k][iss_col_q].q);
          lane_b[k].i = WordW'(h_q[k][iss_row_q].i);
          lane_b[k].q = WordW'(h_q[k][iss_row_q].q);
        end
      end
      Column: begin
        issue = !iss_done_q && col_q != '0;
        lane_conj = 1'b1;
        for (int k = 0; k < Lanes; k++) begin
          if (2'(k) < col_q) begin
            lane_a[k] = num_q[iss_row_q][k];
            lane_b[k] = low_q[col_q][k];
          end
        end
      end
      NewtonT, MeanT: begin
        issue = !iss_done_q;
        lane_a[0].i = rd_q;
        lane_b[0].i = ry_q;
      end
      NewtonY, MeanY: begin
        issue = !iss_done_q;
        lane_a[0].i = ry_q;
        lane_b[0].i = ru_q;
      end
      Lower: begin
        issue = !iss_done_q;
        for (int k = 0; k < Lanes - 1; k++) begin
          if (int'(col_q) + k + 1 < MaxLayers) lane_a[k] = num_q[2'(int'(col_q)+k+1)][col_q];
          lane_b[k].i = rec_q[col_q];
        end
      end
      Forward: begin
        issue = !iss_done_q && row_q != '0;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k] = low_q[row_q][iss_col_q];
          lane_b[k] = sub_q[iss_col_q][k];
        end
      end
      Scale: begin
        issue = !iss_done_q;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k]   = sub_q[iss_row_q][k];
          lane_b[k].i = rec_q[iss_row_q];
        end
      end
      Back: begin
        issue = !iss_done_q && row_q != last_layer;
        lane_conj = 1'b1;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k] = sub_q[iss_col_q][k];
          lane_b[k] = low_q[iss_col_q][row_q];
        end
      end
      Gain: begin
        issue = !iss_done_q;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k] = sub_q[iss_row_q][k];
          lane_b[k] = hp_q[k][iss_row_q];
        end
      end
      MeanMul: begin
        issue = !iss_done_q;
        for (int k = 0; k < Lanes; k++) begin
          lane_a[k].i = WordW'(mean_sum[k] >> 17);
          lane_a[k].q = WordW'(mean_sum[k][16:0]);
          lane_b[k].i = ry_q;
        end
      end
      default: ;
    endcase
  end

  // sums over lanes
  acc_t lane_sum;

  assign lane_mask_col = (phase_q == Column) ? col_q : 2'd0;

  always_comb begin
    lane_sum = '0;
    for (int k = 0; k < Lanes; k++) begin
      if (phase_q != Column || 2'(k) < lane_mask_col) begin
        lane_sum.i = lane_sum.i + result[k].i;
        lane_sum.q = lane_sum.q + result[k].q;
      end
    end
  end

  // exponent and rounded weights of the finished group
  logic signed [WeightExpW-1:0] expo_value;
  weight_t expo_weight[MaxLayers][NumAntennas];

  always_comb begin
    int top;
    int rho[MaxLayers];
    int m;
    int n;
    int clamped;
    top = -1000;
    for (int l = 0; l < MaxLayers; l++) begin
      rho[l] = int'(z_q) - 32 - int'(e_q[l]) - int'(scale_q);
      m = 0;
      for (int a = 0; a < NumAntennas; a++) begin
        if (bits_of(GramW'(sub_q[l][a].i)) > m) m = bits_of(GramW'(sub_q[l][a].i));
        if (bits_of(GramW'(sub_q[l][a].q)) > m) m = bits_of(GramW'(sub_q[l][a].q));
      end
      if (l < int'(layers_q) && m + rho[l] - 15 > top) top = m + rho[l] - 15;
    end
    clamped = top < -32 ? -32 : (top > 31 ? 31 : top);
    expo_value = WeightExpW'(clamped);
    for (int l = 0; l < MaxLayers; l++) begin
      n = clamped - rho[l];
      if (n < -16) n = -16;
      if (n > 25) n = 25;
      for (int a = 0; a < NumAntennas; a++) begin
        logic signed [AccW-1:0] wi;
        logic signed [AccW-1:0] wq;
        wi = rnd(AccW'(sub_q[l][a].i), n);
        wq = rnd(AccW'(sub_q[l][a].q), n);
        if (l >= int'(layers_q)) begin
          expo_weight[l][a] = '0;
        end else begin
          expo_weight[l][a].i = wi > AccW'(32767) ? 16'sd32767 :
              (wi < -AccW'(32768) ? -16'sd32768 : 16'(wi));
          expo_weight[l][a].q = wq > AccW'(32767) ? 16'sd32767 :
              (wq < -AccW'(32768) ? -16'sd32768 : 16'(wq));
        end
      end
    end
  end

  // phase sequence and write-back of results
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_q <= Idle;
      iss_done_q <= 1'b1;
    end else begin
      // next issue position; a phase or row that is entered starts it again below
      if (issue) begin
        unique case (phase_q)
          Gram: begin
            if (iss_col_q == iss_row_q) begin
              iss_col_q <= '0;
              iss_row_q <= iss_row_q + 1'b1;
              if (iss_row_q == last_layer) iss_done_q <= 1'b1;
            end else begin
              iss_col_q <= iss_col_q + 1'b1;
            end
          end
          Column, Scale, Gain: begin
            iss_row_q <= iss_row_q + 1'b1;
            if (iss_row_q == last_layer) iss_done_q <= 1'b1;
          end
          Forward: begin
            iss_col_q <= iss_col_q + 1'b1;
            if (iss_col_q == row_q - 1'b1) iss_done_q <= 1'b1;
          end
          Back: begin
            iss_col_q <= iss_col_q - 1'b1;
            if (iss_col_q == row_q + 1'b1) iss_done_q <= 1'b1;
          end
          default: iss_done_q <= 1'b1;
        endcase
      end

      unique case (phase_q)
        Idle: begin
          if (start) begin
            phase_q <= Gram;
            row_q <= '0;
            col_q <= '0;
            iss_done_q <= 1'b0;
            iss_row_q <= '0;
            iss_col_q <= '0;
          end else if (mean_start) begin
            phase_q <= MeanSeed;
          end
        end

        Gram:
        if (result_valid) begin
          gram_q[row_q][col_q].i <= GramW'(lane_sum.i) + ((row_q == col_q) ? GramW'(sigma_q) : '0);
          gram_q[row_q][col_q].q <= (row_q == col_q) ? '0 : GramW'(lane_sum.q);
          if (col_q == row_q) begin
            col_q <= '0;
            if (row_q == last_layer) phase_q <= Norm;
            else row_q <= row_q + 1'b1;
          end else begin
            col_q <= col_q + 1'b1;
          end
        end

        Norm: begin
          for (int l = 0; l < MaxLayers; l++) begin
            logic signed [5:0] el;
            el = 6'((bits_of(gram_q[l][l].i) - 21) >>> 1);
            e_q[l] <= el;
            for (int a = 0; a < NumAntennas; a++) begin
              hp_q[a][l].i <= WordW'(h_q[a][l].i) <<< (11 - el);
              hp_q[a][l].q <= WordW'(h_q[a][l].q) <<< (11 - el);
            end
          end
          for (int i = 0; i < MaxLayers; i++) begin
            for (int j = 0; j <= i; j++) begin
              int s;
              s = ((bits_of(gram_q[i][i].i) - 21) >>> 1) + ((bits_of(gram_q[j][j].i) - 21) >>> 1);
              if (s >= 0) begin
                ap_q[i][j].i <= WordW'(gram_q[i][j].i >>> s);
                ap_q[i][j].q <= WordW'(gram_q[i][j].q >>> s);
              end else begin
                ap_q[i][j].i <= WordW'(gram_q[i][j].i <<< (-s));
                ap_q[i][j].q <= WordW'(gram_q[i][j].q <<< (-s));
              end
            end
          end
          col_q   <= '0;
          row_q   <= '0;
          phase_q <= Column;
        end

        // pivot and numerators of column col_q; column 0 takes them as they are
        Column: begin
          if (col_q == '0) begin
            logic signed [AccW-1:0] d;
            d = AccW'(ap_q[0][0].i);
            dia_q[0] <= d < 1 ? WordW'(1) : (d > AccW'((1 << 22) - 1) ? WordW'((1 << 22) - 1) : WordW'(d));
            for (int i = 1; i < MaxLayers; i++) num_q[i][0] <= ap_q[i][0];
            phase_q <= Seed;
          end else if (result_valid) begin
            if (row_q == col_q) begin
              logic signed [AccW-1:0] d;
              d = AccW'(ap_q[col_q][col_q].i) - rnd(lane_sum.i, LowFrac);
              dia_q[col_q] <= d < 1 ? WordW'(1) :
                  (d > AccW'((1 << 22) - 1) ? WordW'((1 << 22) - 1) : WordW'(d));
            end else begin
              num_q[row_q][col_q].i <= sat24(
                  AccW'(ap_q[row_q][col_q].i) - rnd(lane_sum.i, LowFrac)
              );
              num_q[row_q][col_q].q <= sat24(
                  AccW'(ap_q[row_q][col_q].q) - rnd(lane_sum.q, LowFrac)
              );
            end
            if (row_q == last_layer) phase_q <= Seed;
            else row_q <= row_q + 1'b1;
          end
        end

        Seed: begin
          logic [4:0] c;
          c = 5'(22 - bits_of(GramW'(dia_q[col_q])));
          shift_q[col_q] <= c;
          rd_q <= dia_q[col_q] <<< c;
          newton_q <= 1'b0;
          phase_q <= SeedLoad;
        end

        SeedLoad, MeanLoad: begin
          ry_q <= WordW'(seed_value);
          phase_q <= (phase_q == MeanLoad) ? MeanT : NewtonT;
          iss_done_q <= 1'b0;
          iss_row_q <= '0;
          iss_col_q <= '0;
        end

        NewtonT, MeanT:
        if (result_valid) begin
          ru_q <= WordW'(AccW'(1 << 23) - rnd(result[0].i, 21));
          phase_q <= (phase_q == MeanT) ? MeanY : NewtonY;
          iss_done_q <= 1'b0;
          iss_row_q <= '0;
          iss_col_q <= '0;
        end

        NewtonY, MeanY:
        if (result_valid) begin
          ry_q <= WordW'(rnd(result[0].i, 22));
          newton_q <= !newton_q;
          iss_done_q <= 1'b0;
          iss_row_q <= '0;
          iss_col_q <= '0;
          if (phase_q == MeanY) begin
            phase_q <= newton_q ? MeanMul : MeanT;
          end else if (!newton_q) begin
            phase_q <= NewtonT;
          end else begin
            rec_q[col_q] <= WordW'(rnd(result[0].i, 22));
            row_q <= '0;
            term_q <= '0;
            if (col_q == last_layer) begin
              phase_q <= Forward;
              iss_done_q <= 1'b1;
            end else begin
              phase_q <= Lower;
            end
          end
        end

        Lower:
        if (result_valid) begin
          for (int k = 0; k < Lanes - 1; k++) begin
            if (int'(col_q) + k + 1 < MaxLayers) begin
              low_q[2'(int'(col_q)+k+1)][col_q].i <= sat24(
                  rnd(result[k].i, 27 - int'(shift_q[col_q]))
              );
              low_q[2'(int'(col_q)+k+1)][col_q].q <= sat24(
                  rnd(result[k].q, 27 - int'(shift_q[col_q]))
              );
            end
          end
          col_q <= col_q + 1'b1;
          row_q <= col_q + 1'b1;
          phase_q <= Column;
          iss_done_q <= 1'b0;
          iss_row_q <= '0;
          iss_col_q <= '0;
          iss_row_q <= col_q + 1'b1;
        end

        // row 0 is the conjugate of h'; every later row takes its terms back to back
        Forward: begin
          if (row_q == '0) begin
            for (int a = 0; a < NumAntennas; a++) begin
              sub_q[0][a].i <= hp_q[a][0].i;
              sub_q[0][a].q <= -hp_q[a][0].q;
              acc_q[a] <= '0;
            end
            iss_done_q <= 1'b0;
            iss_row_q  <= '0;
            iss_col_q  <= '0;
            if (last_layer == '0) begin
              phase_q <= Scale;
            end else begin
              row_q  <= 2'd1;
              term_q <= '0;
            end
          end else if (result_valid) begin
            if (term_q == row_q - 1'b1) begin
              for (int a = 0; a < NumAntennas; a++) begin
                logic signed [AccW-1:0] sum_i;
                logic signed [AccW-1:0] sum_q;
                sum_i = acc_q[a].i + result[a].i;
                sum_q = acc_q[a].q + result[a].q;
                sub_q[row_q][a].i <= sat24(AccW'(hp_q[a][row_q].i) - rnd(sum_i, LowFrac));
                sub_q[row_q][a].q <= sat24(-AccW'(hp_q[a][row_q].q) - rnd(sum_q, LowFrac));
                acc_q[a] <= '0;
              end
              term_q <= '0;
              iss_done_q <= 1'b0;
              iss_row_q <= '0;
              iss_col_q <= '0;
              if (row_q == last_layer) begin
                row_q   <= '0;
                phase_q <= Scale;
              end else begin
                row_q <= row_q + 1'b1;
              end
            end else begin
              for (int a = 0; a < NumAntennas; a++) begin
                acc_q[a].i <= acc_q[a].i + result[a].i;
                acc_q[a].q <= acc_q[a].q + result[a].q;
              end
              term_q <= term_q + 1'b1;
            end
          end
        end

        Scale: begin
          if (result_valid) begin
            for (int a = 0; a < NumAntennas; a++) begin
              sub_q[row_q][a].i <= sat24(rnd(result[a].i, 22 + int'(z_q) - int'(shift_q[row_q])));
              sub_q[row_q][a].q <= sat24(rnd(result[a].q, 22 + int'(z_q) - int'(shift_q[row_q])));
            end
            if (row_q == last_layer) begin
              term_q  <= last_layer;
              phase_q <= Back;
            end else begin
              row_q <= row_q + 1'b1;
            end
          end
        end

        // rows from the last up, terms from the last row down to the row below
        Back: begin
          if (row_q == last_layer) begin
            if (row_q == '0) begin
              phase_q <= Gain;
              iss_done_q <= 1'b0;
              iss_row_q <= '0;
              iss_col_q <= '0;
            end else begin
              row_q <= row_q - 1'b1;
              term_q <= last_layer;
              iss_done_q <= 1'b0;
              iss_row_q <= '0;
              iss_col_q <= '0;
              iss_col_q <= last_layer;
            end
          end else if (result_valid) begin
            if (term_q == row_q + 1'b1) begin
              for (int a = 0; a < NumAntennas; a++) begin
                logic signed [AccW-1:0] sum_i;
                logic signed [AccW-1:0] sum_q;
                sum_i = acc_q[a].i + result[a].i;
                sum_q = acc_q[a].q + result[a].q;
                sub_q[row_q][a].i <= sat24(AccW'(sub_q[row_q][a].i) - rnd(sum_i, LowFrac));
                sub_q[row_q][a].q <= sat24(AccW'(sub_q[row_q][a].q) - rnd(sum_q, LowFrac));
                acc_q[a] <= '0;
              end
              term_q <= last_layer;
              iss_done_q <= 1'b0;
              iss_row_q <= '0;
              iss_col_q <= '0;
              if (row_q == '0) begin
                phase_q <= Gain;
              end else begin
                row_q <= row_q - 1'b1;
                iss_col_q <= last_layer;
              end
            end else begin
              for (int a = 0; a < NumAntennas; a++) begin
                acc_q[a].i <= acc_q[a].i + result[a].i;
                acc_q[a].q <= acc_q[a].q + result[a].q;
              end
              term_q <= term_q - 1'b1;
            end
          end
        end

        Gain:
        if (result_valid) begin
          logic signed [AccW-1:0] g;
          g = rnd(lane_sum.i, 21 - int'(z_q));
          gain_q[row_q] <= g < 0 ? '0 : (g > AccW'(1 << 22) ? (GainFracW + 1)'(1 << 22) : (GainFracW + 1)'(g));
          if (row_q == last_layer) phase_q <= Expo;
          else row_q <= row_q + 1'b1;
        end

        Expo: begin
          for (int l = 0; l < MaxLayers; l++) begin
            for (int a = 0; a < NumAntennas; a++) weight_q[l][a] <= expo_weight[l][a];
          end
          exponent_q <= expo_value;
          phase_q <= Finish;
        end

        Finish: phase_q <= Idle;

        MeanSeed: begin
          logic [4:0] b;
          b = 5'(bits_of(GramW'(mean_count)));
          mean_b_q <= b;
          rd_q <= WordW'(mean_count) <<< (22 - int'(b));
          newton_q <= 1'b0;
          phase_q <= MeanLoad;
        end

        MeanMul:
        if (result_valid) begin
          for (int l = 0; l < MaxLayers; l++) begin
            logic signed [AccW-1:0] full;
            logic signed [AccW-1:0] m;
            full = (result[l].i <<< 17) + result[l].q;
            m = rnd(full, 28 + int'(mean_b_q));
            mean_q[l] <= m > AccW'(32768) ? GainW'(32768) : GainW'(m);
          end
          phase_q <= Finish;
        end

        default: phase_q <= Idle;
      endcase
    end
  end

  // the group's inputs
  always_ff @(posedge clk) begin
    if (phase_q == Idle && start) begin
      layers_q <= layers;
      scale_q  <= scale;
      sigma_q  <= sigma;
      for (int a = 0; a < NumAntennas; a++) begin
        for (int l = 0; l < MaxLayers; l++) h_q[a][l] <= chan[a][l];
      end
    end
  end

  // common exponent of the substitution rows
  always_ff @(posedge clk) begin
    if (phase_q == Forward && row_q == '0) begin
      int cmax;
      cmax = 0;
      for (int l = 0; l < MaxLayers; l++) begin
        if (l < int'(layers_q) && int'(shift_q[l]) > cmax) cmax = int'(shift_q[l]);
      end
      z_q <= 4'((cmax + 1) >> 1);
    end
  end

endmodule
