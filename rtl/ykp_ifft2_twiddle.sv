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
  localparam int unsigned Stages = 4;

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

  // data alignment
  logic [IndexW-1:0] index_q;
  logic signed [Stages-2:0][DataW-1:0] data_i_q;
  logic signed [Stages-2:0][DataW-1:0] data_q_q;

  always_ff @(posedge clk) begin
    index_q  <= index;
    data_i_q <= {data_i_q[Stages-3:0], in_i};
    data_q_q <= {data_q_q[Stages-3:0], in_q};
  end

  // table lookup and quadrant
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

  assign cos_addr = {1'b0, index_q[7:0]};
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

  assign swap = index_q[8];
  assign negate_i = index_q[9] ^ index_q[8];
  assign negate_q = index_q[9];
  assign tw_i = swap ? base_sin : base_cos;
  assign tw_q = swap ? base_cos : base_sin;

  always_ff @(posedge clk) begin
    tw_i_q <= tw_i;
    tw_q_q <= tw_q;
    negate_i_q <= {negate_i_q[Stages-4:0], negate_i};
    negate_q_q <= {negate_q_q[Stages-4:0], negate_q};
  end

  // products, in two halves of the twiddle to meet the clock
  localparam int unsigned SplitW = TwW / 2;
  localparam int unsigned PartW = DataW + SplitW + 1;

  function automatic logic [1:0][PartW-1:0] product(input logic signed [DataW-1:0] x,
                                                    input logic signed [TwW-1:0] w);
    logic [1:0][PartW-1:0] part;
    part[1] = PartW'(x) * PartW'($signed(w[TwW-1:SplitW]));
    part[0] = PartW'(x) * PartW'($signed({1'b0, w[SplitW-1:0]}));
    return part;
  endfunction

  logic [1:0][PartW-1:0] prod_ii_q;
  logic [1:0][PartW-1:0] prod_qq_q;
  logic [1:0][PartW-1:0] prod_iq_q;
  logic [1:0][PartW-1:0] prod_qi_q;

  always_ff @(posedge clk) begin
    prod_ii_q <= product(data_i_q[1], tw_i_q);
    prod_qq_q <= product(data_q_q[1], tw_q_q);
    prod_iq_q <= product(data_i_q[1], tw_q_q);
    prod_qi_q <= product(data_q_q[1], tw_i_q);
  end


  // sum and round half up
  logic signed [SumW-1:0] sum_i;
  logic signed [SumW-1:0] sum_q;
  logic signed [SumW-1:0] round_i;
  logic signed [SumW-1:0] round_q;
  logic bypass;

  // a negated term enters inverted, and its +1 joins the rounding constant, to keep one adder
  function automatic logic [SumW-1:0] upper_term(input logic [PartW-1:0] part, input logic negate);
    return (SumW'($signed(part)) <<< SplitW) ^ {SumW{negate}};
  endfunction

  function automatic logic [SumW-1:0] lower_term(input logic [PartW-1:0] part, input logic negate);
    return SumW'($signed(part)) ^ {SumW{negate}};
  endfunction

  logic negate_ii;
  logic negate_qq;
  logic negate_iq;
  logic negate_qi;

  assign negate_ii = negate_i_q[Stages-3];
  assign negate_qq = !negate_q_q[Stages-3];
  assign negate_iq = negate_q_q[Stages-3];
  assign negate_qi = negate_i_q[Stages-3];

  logic [3:0][SumW-1:0] terms_i;
  logic [3:0][SumW-1:0] terms_q;
  logic [SumW-1:0] carry_i;
  logic [SumW-1:0] carry_q;

  assign terms_i[0] = upper_term(prod_ii_q[1], negate_ii);
  assign terms_i[1] = lower_term(prod_ii_q[0], negate_ii);
  assign terms_i[2] = upper_term(prod_qq_q[1], negate_qq);
  assign terms_i[3] = lower_term(prod_qq_q[0], negate_qq);
  assign carry_i = SumW'(1 << (FracW - 1)) + SumW'({negate_ii, 1'b0}) + SumW'({negate_qq, 1'b0});
  assign sum_i = terms_i[0] + terms_i[1] + terms_i[2] + terms_i[3] + carry_i;

  assign terms_q[0] = upper_term(prod_iq_q[1], negate_iq);
  assign terms_q[1] = lower_term(prod_iq_q[0], negate_iq);
  assign terms_q[2] = upper_term(prod_qi_q[1], negate_qi);
  assign terms_q[3] = lower_term(prod_qi_q[0], negate_qi);
  assign carry_q = SumW'(1 << (FracW - 1)) + SumW'({negate_iq, 1'b0}) + SumW'({negate_qi, 1'b0});
  assign sum_q = terms_q[0] + terms_q[1] + terms_q[2] + terms_q[3] + carry_q;

  assign round_i = sum_i >>> FracW;
  assign round_q = sum_q >>> FracW;
  assign bypass = BypassShort && short_q[Stages-2];

  always_ff @(posedge clk) begin
    out_i <= bypass ? data_i_q[Stages-2] : round_i[DataW-1:0];
    out_q <= bypass ? data_q_q[Stages-2] : round_q[DataW-1:0];
  end

  assign out_valid = valid_q[Stages-1];
  assign out_first = first_q[Stages-1];
  assign out_short = short_q[Stages-1];

  logic unused_round;
  assign unused_round = ^{round_i[SumW-1:DataW], round_q[SumW-1:DataW]};

endmodule
