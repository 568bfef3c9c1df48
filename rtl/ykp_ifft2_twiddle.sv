module ykp_ifft2_twiddle #(
    parameter int unsigned DataW = 20,
    parameter bit Cross = 1'b0,
    parameter int unsigned PairDelay = 4,
    parameter bit BypassShort = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [DataW-1:0] in_i,
    input logic signed [DataW-1:0] in_q,
    output logic next_valid,
    output logic next_first,
    output logic next_short,
    output logic out_valid,
    output logic out_first,
    output logic out_short,
    output logic signed [DataW-1:0] out_i,
    output logic signed [DataW-1:0] out_q
);

  localparam int unsigned PosW = 9;
  localparam int unsigned IndexW = 10;
  localparam int unsigned RomAddrW = 9;
  localparam int unsigned TwW = 16;
  localparam int unsigned ProdW = DataW + TwW;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned FracW = TwW - 1;
  localparam int unsigned LogDelay = $clog2(PairDelay);
  localparam int unsigned Stages = 5;

  // position in the transform
  logic [PosW-1:0] count_q;
  logic [PosW-1:0] pos;

  assign pos = in_first ? '0 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= pos + PosW'(1);
  end

  // twiddle index in units of 2*pi/1024
  logic [IndexW-1:0] index;

  if (Cross) begin : g_cross
    assign index = in_short ? {1'b0, pos[6:0], 2'b00} : {1'b0, pos};
  end else begin : g_pair
    logic [LogDelay-2:0] low;
    logic [1:0] branch;
    logic [LogDelay:0] exponent;

    assign low = pos[LogDelay-2:0];
    assign branch = {pos[LogDelay-1], pos[LogDelay]};
    assign exponent = (LogDelay + 1)'(low) * (LogDelay + 1)'(branch);
    assign index = IndexW'(exponent) << (PosW - LogDelay);
  end

  // tags
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] first_q;
  logic [Stages-1:0] short_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      short_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
      first_q <= {first_q[Stages-2:0], in_valid & in_first};
      short_q <= {short_q[Stages-2:0], in_short};
    end
  end

  // table lookup and quadrant in the cycle of the input
  logic [RomAddrW-1:0] cos_addr;
  logic [RomAddrW-1:0] sin_addr;
  logic [TwW-1:0] cos_value;
  logic [TwW-1:0] sin_value;
  logic signed [TwW-1:0] base_cos;
  logic signed [TwW-1:0] base_sin;
  logic signed [TwW-1:0] tw_i;
  logic signed [TwW-1:0] tw_q;
  logic signed [TwW-1:0] tw_i_q;
  logic signed [TwW-1:0] tw_q_q;
  logic signed [Stages-2:0][DataW-1:0] data_i_q;
  logic signed [Stages-2:0][DataW-1:0] data_q_q;

  assign cos_addr = {1'b0, index[7:0]};
  assign sin_addr = RomAddrW'(256) - cos_addr;

  ykp_ifft2_rom u_cos (
      .addr (cos_addr),
      .value(cos_value)
  );

  ykp_ifft2_rom u_sin (
      .addr (sin_addr),
      .value(sin_value)
  );

  assign base_cos = $signed(cos_value);
  assign base_sin = $signed(sin_value);

  // the quadrant only swaps the magnitudes here, its signs are applied in the sum
  logic swap;
  logic negate_i;
  logic negate_q;
  logic [Stages-3:0] negate_i_q;
  logic [Stages-3:0] negate_q_q;

  assign swap = index[8];
  assign negate_i = index[9] ^ index[8];
  assign negate_q = index[9];
  assign tw_i = swap ? base_sin : base_cos;
  assign tw_q = swap ? base_cos : base_sin;

  always_ff @(posedge clk) begin
    tw_i_q <= tw_i;
    tw_q_q <= tw_q;
    negate_i_q <= {negate_i_q[Stages-4:0], negate_i};
    negate_q_q <= {negate_q_q[Stages-4:0], negate_q};
    data_i_q <= {data_i_q[Stages-3:0], in_i};
    data_q_q <= {data_q_q[Stages-3:0], in_q};
  end

  // products in three pieces of the twiddle, each formed from two halves of its digits over two
  // cycles to meet the clock
  localparam int unsigned Pieces = 3;
  localparam int unsigned PieceW = 6;
  localparam int unsigned TopW = TwW - (Pieces - 1) * PieceW;
  localparam int unsigned PartW = DataW + PieceW + 1;
  localparam int unsigned LowDigitsW = PieceW / 2;
  localparam int unsigned TopLowW = TopW / 2;

  typedef logic [Pieces-1:0][PartW-1:0] parts_t;

  typedef struct packed {
    parts_t low;
    parts_t high;
  } halves_t;

  function automatic halves_t half_products(input logic signed [DataW-1:0] x,
                                            input logic signed [TwW-1:0] w);
    halves_t half;
    for (int p = 0; p < Pieces - 1; p++) begin
      half.low[p] = PartW'(x) * PartW'($signed({1'b0, w[p*PieceW+:LowDigitsW]}));
      half.high[p] = PartW'(x) * PartW'($signed({1'b0, w[p*PieceW+LowDigitsW+:PieceW-LowDigitsW]}));
    end
    half.low[Pieces-1]  = PartW'(x) * PartW'($signed({1'b0, w[TwW-TopW+:TopLowW]}));
    half.high[Pieces-1] = PartW'(x) * PartW'($signed(w[TwW-1-:TopW-TopLowW]));
    return half;
  endfunction

  function automatic parts_t join_halves(input halves_t half);
    parts_t part;
    for (int p = 0; p < Pieces - 1; p++) begin
      part[p] = half.low[p] + (half.high[p] << LowDigitsW);
    end
    part[Pieces-1] = half.low[Pieces-1] + (half.high[Pieces-1] << TopLowW);
    return part;
  endfunction

  parts_t prod_ii_q;
  parts_t prod_qq_q;
  parts_t prod_iq_q;
  parts_t prod_qi_q;

  // the quadrant signs invert the products as they are registered, away from the sums
  logic   flip_ii;
  logic   flip_qq;
  logic   flip_iq;
  logic   flip_qi;

  assign flip_ii = negate_i_q[Stages-4];
  assign flip_qq = !negate_q_q[Stages-4];
  assign flip_iq = negate_q_q[Stages-4];
  assign flip_qi = negate_i_q[Stages-4];

  function automatic parts_t flip(input parts_t part, input logic negate);
    return negate ? ~part : part;
  endfunction

  if (PairDelay == 4 && !Cross) begin : g_eighth
    // only the magnitudes C[0], C[128] and 0 occur here, so the data is multiplied by the two
    // constants and the product chosen a cycle later, which keeps the twiddle off the multipliers
    logic [TwW-1:0] full_value;
    logic [TwW-1:0] diagonal_value;
    logic [1:0] pick_i;
    logic [1:0] pick_q;
    logic [1:0] pick_i_q;
    logic [1:0] pick_q_q;
    logic [1:0] pick_i_a_q;
    logic [1:0] pick_q_a_q;
    halves_t full_i_q;
    halves_t full_q_q;
    halves_t diagonal_i_q;
    halves_t diagonal_q_q;

    ykp_ifft2_rom u_full (
        .addr (RomAddrW'(0)),
        .value(full_value)
    );

    ykp_ifft2_rom u_diagonal (
        .addr (RomAddrW'(128)),
        .value(diagonal_value)
    );

    function automatic halves_t choose(input logic [1:0] pick, input halves_t full,
                                       input halves_t diagonal);
      if (pick[1]) return '0;
      return pick[0] ? diagonal : full;
    endfunction

    // pick 0 full scale, 1 diagonal, 2 zero
    assign pick_i = (cos_addr == '0) ? (swap ? 2'd2 : 2'd0) : 2'd1;
    assign pick_q = (cos_addr == '0) ? (swap ? 2'd0 : 2'd2) : 2'd1;

    // half products as in the general case, the pick applied before they are joined
    always_ff @(posedge clk) begin
      pick_i_q <= pick_i;
      pick_q_q <= pick_q;
      pick_i_a_q <= pick_i_q;
      pick_q_a_q <= pick_q_q;
      full_i_q <= half_products(data_i_q[0], $signed(full_value));
      full_q_q <= half_products(data_q_q[0], $signed(full_value));
      diagonal_i_q <= half_products(data_i_q[0], $signed(diagonal_value));
      diagonal_q_q <= half_products(data_q_q[0], $signed(diagonal_value));
      prod_ii_q <= flip(join_halves(choose(pick_i_a_q, full_i_q, diagonal_i_q)), flip_ii);
      prod_qq_q <= flip(join_halves(choose(pick_q_a_q, full_q_q, diagonal_q_q)), flip_qq);
      prod_iq_q <= flip(join_halves(choose(pick_q_a_q, full_i_q, diagonal_i_q)), flip_iq);
      prod_qi_q <= flip(join_halves(choose(pick_i_a_q, full_q_q, diagonal_q_q)), flip_qi);
    end

    logic unused_twiddle;
    assign unused_twiddle = ^{tw_i_q, tw_q_q};
  end else begin : g_general
    halves_t half_ii_q;
    halves_t half_qq_q;
    halves_t half_iq_q;
    halves_t half_qi_q;

    always_ff @(posedge clk) begin
      half_ii_q <= half_products(data_i_q[0], tw_i_q);
      half_qq_q <= half_products(data_q_q[0], tw_q_q);
      half_iq_q <= half_products(data_i_q[0], tw_q_q);
      half_qi_q <= half_products(data_q_q[0], tw_i_q);
      prod_ii_q <= flip(join_halves(half_ii_q), flip_ii);
      prod_qq_q <= flip(join_halves(half_qq_q), flip_qq);
      prod_iq_q <= flip(join_halves(half_iq_q), flip_iq);
      prod_qi_q <= flip(join_halves(half_qi_q), flip_qi);
    end
  end

  // sums below and above the rounding point. A piece inverted before its shift by k needs 2^k
  // added to be negated, and those constants in the low sum only carry into the result.
  localparam int unsigned LowW = FracW + 3;
  localparam int unsigned HighW = DataW;
  localparam int unsigned NegateFix = (1 << (2 * PieceW)) + (1 << PieceW) + 1;

  logic negate_ii;
  logic negate_qq;
  logic negate_iq;
  logic negate_qi;

  assign negate_ii = negate_i_q[Stages-3];
  assign negate_qq = !negate_q_q[Stages-3];
  assign negate_iq = negate_q_q[Stages-3];
  assign negate_qi = negate_i_q[Stages-3];

  function automatic logic [SumW-1:0] term(input logic [PartW-1:0] part, input int piece);
    return SumW'($signed(part)) << (piece * PieceW);
  endfunction

  localparam int unsigned CarryW = LowW - FracW;

  logic [CarryW-1:0] carry_i_q;
  logic [CarryW-1:0] carry_q_q;
  logic [ HighW-1:0] high_i_q;
  logic [ HighW-1:0] high_q_q;

  always_ff @(posedge clk) begin
    logic [LowW-1:0] low_i;
    logic [LowW-1:0] low_q;
    logic [HighW-1:0] high_i;
    logic [HighW-1:0] high_q;
    logic [3:0][SumW-1:0] terms;
    low_i = LowW'(1 << (FracW - 1)) + LowW'(NegateFix) * LowW'(negate_ii) +
        LowW'(NegateFix) * LowW'(negate_qq);
    low_q = LowW'(1 << (FracW - 1)) + LowW'(NegateFix) * LowW'(negate_iq) +
        LowW'(NegateFix) * LowW'(negate_qi);
    high_i = '0;
    high_q = '0;
    for (int p = 0; p < Pieces; p++) begin
      terms[0] = term(prod_ii_q[p], p);
      terms[1] = term(prod_qq_q[p], p);
      terms[2] = term(prod_iq_q[p], p);
      terms[3] = term(prod_qi_q[p], p);
      low_i = low_i + LowW'(terms[0][FracW-1:0]) + LowW'(terms[1][FracW-1:0]);
      high_i = high_i + terms[0][FracW+:HighW] + terms[1][FracW+:HighW];
      low_q = low_q + LowW'(terms[2][FracW-1:0]) + LowW'(terms[3][FracW-1:0]);
      high_q = high_q + terms[2][FracW+:HighW] + terms[3][FracW+:HighW];
    end
    carry_i_q <= low_i[LowW-1:FracW];
    carry_q_q <= low_q[LowW-1:FracW];
    high_i_q  <= high_i;
    high_q_q  <= high_q;
  end

  // join, or pass a skipped twiddle
  logic bypass;

  assign bypass = BypassShort && short_q[Stages-2];

  always_ff @(posedge clk) begin
    out_i <= bypass ? data_i_q[Stages-2] : high_i_q + HighW'(carry_i_q);
    out_q <= bypass ? data_q_q[Stages-2] : high_q_q + HighW'(carry_q_q);
  end

  assign next_valid = valid_q[Stages-2];
  assign next_first = first_q[Stages-2];
  assign next_short = short_q[Stages-2];

  assign out_valid  = valid_q[Stages-1];
  assign out_first  = first_q[Stages-1];
  assign out_short  = short_q[Stages-1];

endmodule
