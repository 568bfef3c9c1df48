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
    input  logic                               mean_go,
    input  logic [MaxLayers-1:0][GainSumW-1:0] mean_sum,
    input  logic [      ScW-1:0]               mean_count,
    output logic [MaxLayers-1:0][   GainW-1:0] mean
);

  localparam int unsigned WordW = 24;
  localparam int unsigned ProdW = 2 * WordW;
  localparam int unsigned GramW = 36;
  localparam int unsigned AccW = ProdW + 4;
  localparam int unsigned Lanes = 4;
  localparam int unsigned MultLat = 3;
  localparam int unsigned ResultLat = MultLat + 2;
  localparam int unsigned LowFrac = 16;
  localparam int unsigned RhoW = 9;
  localparam int unsigned BitsW = 5;
  localparam int unsigned RoundW = 6;
  localparam int unsigned HalfW = 18;
  localparam int unsigned ShiftedW = WordW + 18;
  localparam int unsigned SplitW = 26;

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
    NormExp,
    Norm,
    Column,
    Seed,
    NewtonT,
    NewtonY,
    Lower,
    Forward,
    Scale,
    Back,
    Gain,
    Expo,
    Round,
    Finish,
    MeanSeed,
    MeanT,
    MeanY,
    MeanWait,
    MeanMul,
    MeanCarry,
    MeanHigh,
    MeanShift,
    MeanRound
  } phase_e;

  // phases that issue, each with a flag of its own so that the operand selects need no decoder
  typedef struct packed {
    logic gram;
    logic column;
    logic step_t;
    logic step_y;
    logic lower;
    logic forward;
    logic scale;
    logic back;
    logic gain;
    logic mean;
  } issue_phase_t;

  // rounding to nearest, ties up; the bit below the cut is added instead of a half LSB before the
  // shift, which gives the same value with one carry chain less
  function automatic logic signed [AccW-1:0] rnd(input logic signed [AccW-1:0] value,
                                                 input int shift);
    logic signed [AccW-1:0] half;
    logic signed [AccW-1:0] shifted;
    if (shift <= 0) return value <<< (-shift);
    half = value >>> (shift - 1);
    shifted = half >>> 1;
    return shifted + AccW'(half[0]);
  endfunction

  // base - rnd(value, shift) in one adder with a carry in
  function automatic logic signed [AccW-1:0] sub_rnd(
      input logic signed [AccW-1:0] base, input logic signed [AccW-1:0] value, input int shift);
    logic signed [AccW-1:0] half;
    logic signed [AccW-1:0] shifted;
    half = value >>> (shift - 1);
    shifted = half >>> 1;
    return base + ~shifted + AccW'(!half[0]);
  endfunction

  function automatic logic signed [WordW-1:0] sat24(input logic signed [AccW-1:0] value);
    logic [AccW-WordW:0] top;
    top = value[AccW-1:WordW-1];
    if (top == '0 || top == '1) return WordW'(value);
    return value[AccW-1] ? WordW'(-(1 << (WordW - 1))) : WordW'((1 << (WordW - 1)) - 1);
  endfunction

  // sat24(rnd(value, shift)) for shift > 0; the limits are found before the rounding bit is
  // added, so that the increment is only as wide as the result
  function automatic logic signed [WordW-1:0] rnd_sat24(input logic signed [AccW-1:0] value,
                                                        input int shift);
    logic signed [AccW-1:0] half;
    logic signed [AccW-1:0] shifted;
    logic [AccW-WordW:0] top;
    half = value >>> (shift - 1);
    shifted = half >>> 1;
    top = shifted[AccW-1:WordW-1];
    if (top == '0 && !(shifted[WordW-2:0] == '1 && half[0]))
      return WordW'(shifted) + WordW'(half[0]);
    if (top == '1) return WordW'(shifted) + WordW'(half[0]);
    return shifted[AccW-1] ? WordW'(-(1 << (WordW - 1))) : WordW'((1 << (WordW - 1)) - 1);
  endfunction

  // pivot limited to [1, 2^22 - 1]
  function automatic logic signed [WordW-1:0] pivot(input logic signed [AccW-1:0] value);
    if (value[AccW-1] || value == '0) return WordW'(1);
    if (value[AccW-2:22] != '0) return WordW'((1 << 22) - 1);
    return WordW'(value);
  endfunction

  // value shifted right by cut - 1 (left where cut < 1), limited to HalfW bits
  function automatic logic signed [HalfW-1:0] half_cut(input logic signed [WordW-1:0] value,
                                                       input logic signed [RoundW-1:0] cut);
    logic signed [ShiftedW-1:0] shifted;
    logic [ShiftedW-HalfW:0] top;
    if (cut > 0) shifted = ShiftedW'(value) >>> (cut - 1);
    else shifted = ShiftedW'(value) <<< (1 - cut);
    top = shifted[ShiftedW-1:HalfW-1];
    if (top == '0 || top == '1) return HalfW'(shifted);
    return shifted[ShiftedW-1] ? HalfW'(-(1 << (HalfW - 1))) : HalfW'((1 << (HalfW - 1)) - 1);
  endfunction

  // (half + 1) / 2 saturated to 16 bits
  function automatic logic signed [15:0] round_half(input logic signed [HalfW-1:0] half);
    logic signed [HalfW:0] sum;
    sum = ((HalfW + 1)'(half) + (HalfW + 1)'(1)) >>> 1;
    if (sum[HalfW:15] == '0 || sum[HalfW:15] == '1) return 16'(sum);
    return sum[HalfW] ? -16'sd32768 : 16'sd32767;
  endfunction

  // bits of the magnitude, ones' complement for negative values
  function automatic int bits_of(input logic signed [GramW-1:0] value);
    logic [GramW-1:0] magnitude;
    magnitude = value[GramW-1] ? ~value : value;
    bits_of   = 0;
    for (int b = 0; b < GramW; b++) if (magnitude[b]) bits_of = b + 1;
  endfunction

  function automatic int bits_of_magnitude(input logic [WordW-1:0] magnitude);
    bits_of_magnitude = 0;
    for (int b = 0; b < WordW; b++) if (magnitude[b]) bits_of_magnitude = b + 1;
  endfunction

  logic [SigmaW-1:0] sigma_q;

  // lanes of complex multipliers
  cword_t lane_a[Lanes];
  cword_t lane_b[Lanes];
  logic lane_conj;
  logic lane_accumulate;
  logic lane_late;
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

  // Products are used three cycles after their issue by the real multiplies (reciprocal, pivot
  // and mean scaling), whose imaginary operand is zero. Complex products take one more cycle,
  // and lane sums and running sums another one.
  logic [ResultLat-1:0] tag_valid_q;
  logic [ResultLat-1:0] tag_late_q;
  logic [MultLat-2:0] tag_conj_q;
  logic [MultLat-1:0] tag_accumulate_q;
  logic [Lanes-1:0] conj_lane_q;
  logic [Lanes-1:0] accumulate_lane_q;
  logic product_valid;
  logic result_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) tag_valid_q <= '0;
    else tag_valid_q <= {tag_valid_q[ResultLat-2:0], issue};
    tag_late_q <= {tag_late_q[ResultLat-2:0], lane_late};
    tag_conj_q <= {tag_conj_q[MultLat-3:0], lane_conj};
    tag_accumulate_q <= {tag_accumulate_q[MultLat-2:0], lane_accumulate};

    // one copy per lane, to keep the fan-out of these selects low
    conj_lane_q <= {Lanes{tag_conj_q[MultLat-2]}};
    accumulate_lane_q <= {Lanes{tag_accumulate_q[MultLat-1]}};
  end

  assign product_valid = tag_valid_q[MultLat-1] && !tag_late_q[MultLat-1];
  assign result_valid  = tag_valid_q[ResultLat-1] && tag_late_q[ResultLat-1];

  // complex product per lane; a subtrahend enters inverted with a carry in
  acc_t part_q  [Lanes];
  acc_t result_q[Lanes];
  acc_t total_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      logic conj;
      conj = conj_lane_q[k];
      part_q[k].i <= AccW'(prod_ii[k]) + (conj ? AccW'(prod_qq[k]) : ~AccW'(prod_qq[k])) +
          AccW'(!conj);
      part_q[k].q <= AccW'(prod_qi[k]) + (conj ? ~AccW'(prod_iq[k]) : AccW'(prod_iq[k])) +
          AccW'(conj);
    end
  end

  // running sum per lane and sum over lanes
  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      if (accumulate_lane_q[k]) begin
        result_q[k].i <= result_q[k].i + part_q[k].i;
        result_q[k].q <= result_q[k].q + part_q[k].q;
      end else begin
        result_q[k] <= part_q[k];
      end
    end
    total_q.i <= (part_q[0].i + part_q[1].i) + (part_q[2].i + part_q[3].i);
    total_q.q <= (part_q[0].q + part_q[1].q) + (part_q[2].q + part_q[3].q);
  end

  // state of the group in work
  phase_e phase_q;
  issue_phase_t issue_phase_q;
  logic [1:0] row_q;
  logic [1:0] col_q;
  logic [1:0] term_q;
  logic [1:0] iss_row_q;
  logic [1:0] iss_col_q;
  logic iss_done_q;
  logic newton_q;
  logic [LayerCountW-1:0] layers_q;
  logic signed [ScaleW-1:0] scale_q;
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
  logic signed [AccW-1:0] full_q[MaxLayers];
  logic [WordW-1:0] mean_low_q[MaxLayers];
  logic [MaxLayers-1:0] mean_carry_q;
  logic [3:0] z_q;
  logic [GainFracW:0] gain_q[MaxLayers];
  logic [4:0] mean_b_q;
  weight_t weight_q[MaxLayers][NumAntennas];
  logic signed [WeightExpW-1:0] exponent_q;
  logic [GainW-1:0] mean_q[MaxLayers];

  logic [1:0] last_layer;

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

  // normalized argument and seed of the reciprocal
  logic [4:0] seed_shift;
  logic [4:0] seed_bits;
  logic signed [WordW-1:0] seed_argument;
  logic [22:0] seed_value;

  always_comb begin
    seed_bits  = 5'(bits_of(GramW'(rd_q)));
    seed_shift = 5'(22 - bits_of(GramW'(dia_q[col_q])));
    if (phase_q == MeanSeed) seed_argument = rd_q <<< (22 - int'(seed_bits));
    else seed_argument = dia_q[col_q] <<< seed_shift;
  end

  ykp_ul_mmse_seed u_seed (
      .index(seed_argument[20:15]),
      .value(seed_value)
  );

  // operands of the next op; independent ops of a phase issue back to back
  always_comb begin
    issue = 1'b0;
    lane_conj = 1'b0;
    lane_accumulate = 1'b0;
    lane_late = 1'b1;
    for (int k = 0; k < Lanes; k++) begin
      lane_a[k] = '0;
      lane_b[k] = '0;
    end

    // the issuing phase's flag gates its operands, and the flags are one-hot out of reset
    if (issue_phase_q.gram) begin
      issue |= !iss_done_q;
      lane_conj = 1'b1;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k].i |= WordW'(h_q[k][iss_col_q].i);
        lane_a[k].q |= WordW'(h_q[k][iss_col_q].q);
        lane_b[k].i |= WordW'(h_q[k][iss_row_q].i);
        lane_b[k].q |= WordW'(h_q[k][iss_row_q].q);
      end
    end
    if (issue_phase_q.column) begin
      issue |= !iss_done_q && col_q != '0;
      lane_conj = 1'b1;
      for (int k = 0; k < Lanes; k++) begin
        if (2'(k) < col_q) begin
          lane_a[k] |= num_q[iss_row_q][k];
          lane_b[k] |= low_q[col_q][k];
        end
      end
    end
    if (issue_phase_q.step_t) begin
      issue |= !iss_done_q;
      lane_late = 1'b0;
      lane_a[0].i |= rd_q;
      lane_b[0].i |= ry_q;
    end
    if (issue_phase_q.step_y) begin
      issue |= !iss_done_q;
      lane_late = 1'b0;
      lane_a[0].i |= ry_q;
      lane_b[0].i |= ru_q;
    end
    if (issue_phase_q.lower) begin
      issue |= !iss_done_q;
      lane_late = 1'b0;
      for (int k = 0; k < Lanes - 1; k++) begin
        if (int'(col_q) + k + 1 < MaxLayers) lane_a[k] |= num_q[col_q+2'(unsigned'(k+1))][col_q];
        lane_b[k].i |= rec_q[col_q];
      end
    end
    if (issue_phase_q.forward) begin
      issue |= !iss_done_q && row_q != '0;
      lane_accumulate |= iss_col_q != '0;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k] |= low_q[row_q][iss_col_q];
        lane_b[k] |= sub_q[iss_col_q][k];
      end
    end
    if (issue_phase_q.scale) begin
      issue |= !iss_done_q;
      lane_late = 1'b0;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k] |= sub_q[iss_row_q][k];
        lane_b[k].i |= rec_q[iss_row_q];
      end
    end
    if (issue_phase_q.back) begin
      issue |= !iss_done_q && row_q != last_layer;
      lane_conj = 1'b1;
      lane_accumulate |= iss_col_q != last_layer;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k] |= sub_q[iss_col_q][k];
        lane_b[k] |= low_q[iss_col_q][row_q];
      end
    end
    if (issue_phase_q.gain) begin
      issue |= !iss_done_q;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k] |= sub_q[iss_row_q][k];
        lane_b[k] |= hp_q[k][iss_row_q];
      end
    end
    if (issue_phase_q.mean) begin
      issue |= !iss_done_q;
      for (int k = 0; k < Lanes; k++) begin
        lane_a[k].i |= WordW'(full_q[k] >>> 17);
        lane_a[k].q |= WordW'(full_q[k][16:0]);
        lane_b[k].i |= ry_q;
      end
    end
  end

  // Exponent of the finished group in three register steps. The rows of V no longer change while
  // the gains are formed, which takes more than three cycles, so the steps run every cycle.
  logic [BitsW-1:0] row_bits_q[MaxLayers];
  logic signed [RhoW-1:0] rho_q[MaxLayers];
  logic signed [WeightExpW-1:0] expo_q;
  logic signed [RoundW-1:0] cut_q[MaxLayers];

  localparam int unsigned LevelW = 11;

  function automatic logic signed [LevelW-1:0] larger(input logic signed [LevelW-1:0] first,
                                                      input logic signed [LevelW-1:0] second);
    return (first > second) ? first : second;
  endfunction

  always_ff @(posedge clk) begin
    logic signed [LevelW-1:0] level[MaxLayers];
    logic signed [LevelW-1:0] top;
    for (int l = 0; l < MaxLayers; l++) begin
      logic [WordW-1:0] magnitude;
      magnitude = '0;
      for (int a = 0; a < NumAntennas; a++) begin
        magnitude |= sub_q[l][a].i[WordW-1] ? ~sub_q[l][a].i : sub_q[l][a].i;
        magnitude |= sub_q[l][a].q[WordW-1] ? ~sub_q[l][a].q : sub_q[l][a].q;
      end
      row_bits_q[l] <= BitsW'(bits_of_magnitude(magnitude));
      rho_q[l] <= RhoW'(int'(z_q) - 32 - int'(e_q[l]) - int'(scale_q));
    end

    // largest level by a tree, where a chain of four compares missed the period; layers from L up
    // take the lowest value, which the limit turns into -32
    for (int l = 0; l < MaxLayers; l++) begin
      if (l < int'(layers_q)) begin
        level[l] = LevelW'($signed({1'b0, row_bits_q[l]})) + LevelW'(rho_q[l]) - LevelW'(15);
      end else begin
        level[l] = LevelW'(-(1 << (LevelW - 1)));
      end
    end
    top = larger(larger(level[0], level[1]), larger(level[2], level[3]));
    if (top < LevelW'(-32)) expo_q <= WeightExpW'(-32);
    else if (top > LevelW'(31)) expo_q <= WeightExpW'(31);
    else expo_q <= WeightExpW'(top);

    for (int l = 0; l < MaxLayers; l++) begin
      int n;
      n = int'(expo_q) - int'(rho_q[l]);
      if (n < -16) n = -16;
      if (n > 25) n = 25;
      cut_q[l] <= RoundW'(n);
    end
  end

  // Phase sequence and write-back of results. Reset and flush take only the control state and
  // override the rest of the block, so that no data register's enable waits for them.
  always_ff @(posedge clk) begin
    phase_e next_phase;
    next_phase = phase_q;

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
          next_phase = Gram;
          row_q <= '0;
          col_q <= '0;
          iss_done_q <= 1'b0;
          iss_row_q <= '0;
          iss_col_q <= '0;
        end else if (mean_start) begin
          next_phase = MeanSeed;
          rd_q <= WordW'(mean_count);
        end
      end

      Gram:
      if (result_valid) begin
        gram_q[row_q][col_q].i <= GramW'(total_q.i) + ((row_q == col_q) ? GramW'(sigma_q) : '0);
        gram_q[row_q][col_q].q <= (row_q == col_q) ? '0 : GramW'(total_q.q);
        if (col_q == row_q) begin
          col_q <= '0;
          if (row_q == last_layer) next_phase = NormExp;
          else row_q <= row_q + 1'b1;
        end else begin
          col_q <= col_q + 1'b1;
        end
      end

      NormExp: begin
        for (int l = 0; l < MaxLayers; l++) e_q[l] <= 6'((bits_of(gram_q[l][l].i) - 21) >>> 1);
        next_phase = Norm;
      end

      // row 0 of the forward substitution is the conjugate of h' and is written here
      Norm: begin
        for (int l = 0; l < MaxLayers; l++) begin
          for (int a = 0; a < NumAntennas; a++) begin
            hp_q[a][l].i <= WordW'(h_q[a][l].i) <<< (11 - e_q[l]);
            hp_q[a][l].q <= WordW'(h_q[a][l].q) <<< (11 - e_q[l]);
          end
        end
        for (int a = 0; a < NumAntennas; a++) begin
          sub_q[0][a].i <= WordW'(h_q[a][0].i) <<< (11 - e_q[0]);
          sub_q[0][a].q <= -(WordW'(h_q[a][0].q) <<< (11 - e_q[0]));
        end
        for (int i = 0; i < MaxLayers; i++) begin
          for (int j = 0; j <= i; j++) begin
            int s;
            s = int'(e_q[i]) + int'(e_q[j]);
            if (s >= 0) begin
              ap_q[i][j].i <= WordW'(gram_q[i][j].i >>> s);
              ap_q[i][j].q <= WordW'(gram_q[i][j].q >>> s);
            end else begin
              ap_q[i][j].i <= WordW'(gram_q[i][j].i <<< (-s));
              ap_q[i][j].q <= WordW'(gram_q[i][j].q <<< (-s));
            end
          end
        end
        col_q <= '0;
        row_q <= '0;
        next_phase = Column;
      end

      // pivot and numerators of column col_q; column 0 takes them as they are
      Column: begin
        if (col_q == '0) begin
          dia_q[0] <= pivot(AccW'(ap_q[0][0].i));
          for (int i = 1; i < MaxLayers; i++) num_q[i][0] <= ap_q[i][0];
          next_phase = Seed;
        end else if (result_valid) begin
          if (row_q == col_q) begin
            dia_q[col_q] <= pivot(sub_rnd(AccW'(ap_q[col_q][col_q].i), total_q.i, LowFrac));
          end else begin
            num_q[row_q][col_q].i <= sat24(
                sub_rnd(AccW'(ap_q[row_q][col_q].i), total_q.i, LowFrac)
            );
            num_q[row_q][col_q].q <= sat24(
                sub_rnd(AccW'(ap_q[row_q][col_q].q), total_q.q, LowFrac)
            );
          end
          if (row_q == last_layer) next_phase = Seed;
          else row_q <= row_q + 1'b1;
        end
      end

      Seed, MeanSeed: begin
        if (phase_q == MeanSeed) mean_b_q <= seed_bits;
        else shift_q[col_q] <= seed_shift;
        rd_q <= seed_argument;
        ry_q <= WordW'(seed_value);
        newton_q <= 1'b0;
        next_phase = (phase_q == MeanSeed) ? MeanT : NewtonT;
        iss_done_q <= 1'b0;
        iss_row_q  <= '0;
        iss_col_q  <= '0;
      end

      NewtonT, MeanT:
      if (product_valid) begin
        ru_q <= WordW'(sub_rnd(AccW'(1 << 23), AccW'(prod_ii[0]), 21));
        next_phase = (phase_q == MeanT) ? MeanY : NewtonY;
        iss_done_q <= 1'b0;
        iss_row_q  <= '0;
        iss_col_q  <= '0;
      end

      NewtonY, MeanY:
      if (product_valid) begin
        ry_q <= WordW'(rnd(AccW'(prod_ii[0]), 22));
        newton_q <= !newton_q;
        iss_done_q <= 1'b0;
        iss_row_q <= '0;
        iss_col_q <= '0;
        if (phase_q == MeanY) begin
          next_phase = newton_q ? MeanWait : MeanT;
        end else if (!newton_q) begin
          next_phase = NewtonT;
        end else begin
          rec_q[col_q] <= WordW'(rnd(AccW'(prod_ii[0]), 22));
          row_q <= '0;
          term_q <= '0;
          if (col_q != last_layer) begin
            next_phase = Lower;
          end else if (last_layer == '0) begin
            next_phase = Scale;
          end else begin
            next_phase = Forward;
            row_q <= 2'd1;
          end
        end
      end

      Lower:
      if (product_valid) begin
        for (int k = 0; k < Lanes - 1; k++) begin
          if (int'(col_q) + k + 1 < MaxLayers) begin
            low_q[col_q+2'(unsigned'(k+1))][col_q].i <= rnd_sat24(
                AccW'(prod_ii[k]), 27 - int'(shift_q[col_q])
            );
            low_q[col_q+2'(unsigned'(k+1))][col_q].q <= rnd_sat24(
                AccW'(prod_qi[k]), 27 - int'(shift_q[col_q])
            );
          end
        end
        col_q <= col_q + 1'b1;
        row_q <= col_q + 1'b1;
        next_phase = Column;
        iss_done_q <= 1'b0;
        iss_col_q  <= '0;
        iss_row_q  <= col_q + 1'b1;
      end

      // rows from 1 on, their terms back to back, summed in the result registers
      Forward: begin
        if (result_valid) begin
          if (term_q == row_q - 1'b1) begin
            for (int a = 0; a < NumAntennas; a++) begin
              sub_q[row_q][a].i <= sat24(sub_rnd(AccW'(hp_q[a][row_q].i), result_q[a].i, LowFrac));
              sub_q[row_q][a].q <= sat24(sub_rnd(-AccW'(hp_q[a][row_q].q), result_q[a].q, LowFrac));
            end
            term_q <= '0;
            iss_done_q <= 1'b0;
            iss_row_q <= '0;
            iss_col_q <= '0;
            if (row_q == last_layer) begin
              row_q <= '0;
              next_phase = Scale;
            end else begin
              row_q <= row_q + 1'b1;
            end
          end else begin
            term_q <= term_q + 1'b1;
          end
        end
      end

      Scale: begin
        if (product_valid) begin
          for (int a = 0; a < NumAntennas; a++) begin
            sub_q[row_q][a].i <= rnd_sat24(
                AccW'(prod_ii[a]), 22 + int'(z_q) - int'(shift_q[row_q])
            );
            sub_q[row_q][a].q <= rnd_sat24(
                AccW'(prod_qi[a]), 22 + int'(z_q) - int'(shift_q[row_q])
            );
          end
          if (row_q != last_layer) begin
            row_q <= row_q + 1'b1;
          end else if (last_layer == '0) begin
            next_phase = Gain;
            iss_done_q <= 1'b0;
            iss_row_q  <= '0;
            iss_col_q  <= '0;
          end else begin
            next_phase = Back;
            row_q <= last_layer - 1'b1;
            term_q <= last_layer;
            iss_done_q <= 1'b0;
            iss_row_q <= '0;
            iss_col_q <= last_layer;
          end
        end
      end

      // rows from the last up, terms from the last row down to the row below
      Back: begin
        if (result_valid) begin
          if (term_q == row_q + 1'b1) begin
            for (int a = 0; a < NumAntennas; a++) begin
              sub_q[row_q][a].i <= sat24(sub_rnd(AccW'(sub_q[row_q][a].i), result_q[a].i, LowFrac));
              sub_q[row_q][a].q <= sat24(sub_rnd(AccW'(sub_q[row_q][a].q), result_q[a].q, LowFrac));
            end
            term_q <= last_layer;
            iss_done_q <= 1'b0;
            iss_row_q <= '0;
            iss_col_q <= '0;
            if (row_q == '0) begin
              next_phase = Gain;
            end else begin
              row_q <= row_q - 1'b1;
              iss_col_q <= last_layer;
            end
          end else begin
            term_q <= term_q - 1'b1;
          end
        end
      end

      Gain:
      if (result_valid) begin
        logic signed [AccW-1:0] half;
        logic signed [AccW-1:0] t;
        logic b;
        half = total_q.i >>> (20 - int'(z_q));
        t = half >>> 1;
        b = half[0];
        if (t[AccW-1] && !(t == '1 && b)) begin
          gain_q[row_q] <= '0;
        end else if (!t[AccW-1] && (t[AccW-2:22] > 1 || (t[AccW-2:22] == 1 && (t[21:0] != '0 || b)))) begin
          gain_q[row_q] <= (GainFracW + 1)'(1 << 22);
        end else begin
          gain_q[row_q] <= (GainFracW + 1)'(t[22:0] + 23'(b));
        end
        if (row_q == last_layer) next_phase = Expo;
        else row_q <= row_q + 1'b1;
      end

      // Each part is shifted to keep one bit below the cut and limited to 18 bits, which keeps
      // every saturation; Round adds that bit and saturates to 16 bits.
      Expo: begin
        for (int l = 0; l < MaxLayers; l++) begin
          for (int a = 0; a < NumAntennas; a++) begin
            sub_q[l][a].i <= WordW'(half_cut(sub_q[l][a].i, cut_q[l]));
            sub_q[l][a].q <= WordW'(half_cut(sub_q[l][a].q, cut_q[l]));
          end
        end
        exponent_q <= expo_q;
        next_phase = Round;
      end

      Round: begin
        for (int l = 0; l < MaxLayers; l++) begin
          for (int a = 0; a < NumAntennas; a++) begin
            if (l >= int'(layers_q)) begin
              weight_q[l][a] <= '0;
            end else begin
              weight_q[l][a].i <= round_half(HalfW'(sub_q[l][a].i));
              weight_q[l][a].q <= round_half(HalfW'(sub_q[l][a].q));
            end
          end
        end
        next_phase = Finish;
      end

      Finish: next_phase = Idle;

      // the sums wait in full_q for their product, which later takes their place
      MeanWait:
      if (mean_go) begin
        for (int l = 0; l < MaxLayers; l++) full_q[l] <= AccW'(mean_sum[l]);
        next_phase = MeanMul;
        iss_done_q <= 1'b0;
      end

      // The sum times the reciprocal is formed divided by 2^17 and rounded down, from the
      // products of its upper and lower parts. The rounding point of the mean lies at least 29
      // bits up, so the 17 bits left out never change it. The addition takes two steps.
      MeanMul:
      if (result_valid) begin
        for (int l = 0; l < MaxLayers; l++) begin
          full_q[l] <= result_q[l].i;
          mean_low_q[l] <= WordW'(result_q[l].q >>> 17);
        end
        next_phase = MeanCarry;
      end

      MeanCarry: begin
        for (int l = 0; l < MaxLayers; l++) begin
          {mean_carry_q[l], full_q[l][SplitW-1:0]} <= (SplitW + 1)'(full_q[l][SplitW-1:0]) +
              (SplitW + 1)'(mean_low_q[l]);
        end
        next_phase = MeanHigh;
      end

      MeanHigh: begin
        for (int l = 0; l < MaxLayers; l++) begin
          full_q[l][AccW-1:SplitW] <= full_q[l][AccW-1:SplitW] + (AccW - SplitW)'(mean_carry_q[l]);
        end
        next_phase = MeanShift;
      end

      // one bit below the rounding point is kept for MeanRound
      MeanShift: begin
        for (int l = 0; l < MaxLayers; l++) full_q[l] <= full_q[l] >>> (10 + int'(mean_b_q));
        next_phase = MeanRound;
      end

      MeanRound: begin
        for (int l = 0; l < MaxLayers; l++) begin
          logic signed [AccW-1:0] half;
          logic signed [AccW-1:0] m;
          half = full_q[l] >>> 1;
          m = half + AccW'(full_q[l][0]);
          mean_q[l] <= m > AccW'(32768) ? GainW'(32768) : GainW'(m);
        end
        next_phase = Finish;
      end

      default: next_phase = Idle;
    endcase

    if (!rst_n || flush) begin
      next_phase = Idle;
      iss_done_q <= 1'b1;
    end

    phase_q <= next_phase;
    issue_phase_q.gram <= next_phase == Gram;
    issue_phase_q.column <= next_phase == Column;
    issue_phase_q.step_t <= next_phase == NewtonT || next_phase == MeanT;
    issue_phase_q.step_y <= next_phase == NewtonY || next_phase == MeanY;
    issue_phase_q.lower <= next_phase == Lower;
    issue_phase_q.forward <= next_phase == Forward;
    issue_phase_q.scale <= next_phase == Scale;
    issue_phase_q.back <= next_phase == Back;
    issue_phase_q.gain <= next_phase == Gain;
    issue_phase_q.mean <= next_phase == MeanMul;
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

  // Common exponent of the substitution rows, first used by Scale. The last pivot shift is
  // known from the last Seed on, many cycles before that.
  always_ff @(posedge clk) begin
    int cmax;
    cmax = 0;
    for (int l = 0; l < MaxLayers; l++) begin
      if (l < int'(layers_q) && int'(shift_q[l]) > cmax) cmax = int'(shift_q[l]);
    end
    z_q <= 4'((cmax + 1) >> 1);
  end

endmodule
