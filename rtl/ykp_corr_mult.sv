module ykp_corr_mult
  import ykp_pkg::*;
#(
    parameter int unsigned OutW = 18
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic [ExpW-1:0] in_align,
    input logic [WordW-1:0] in_word,
    input cplx_t [1:0] in_bin,
    output logic out_valid,
    output logic out_first,
    output logic out_short,
    output logic [1:0][OutW-1:0] out_i,
    output logic [1:0][OutW-1:0] out_q
);

  localparam int unsigned Stages = 6;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MaxShift = SampleW + 1;
  localparam int unsigned WideW = SampleW + 2;
  localparam int unsigned SumW = 2 * SampleW + 1;
  localparam int unsigned FracW = SampleW - 1;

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

  // input registers
  cplx_t [1:0] spec_q;
  cplx_t [1:0] bin_q;
  logic [ShiftW-1:0] shift_q;
  logic [WideW-1:0] half_q;
  logic [ShiftW-1:0] clamped;

  assign clamped = (in_align > ExpW'(MaxShift)) ? ShiftW'(MaxShift) : ShiftW'(in_align);

  always_ff @(posedge clk) begin
    spec_q  <= in_word;
    bin_q   <= in_bin;
    shift_q <= clamped;
    half_q  <= (clamped == '0) ? '0 : WideW'(1) << (clamped - ShiftW'(1));
  end

  // alignment, rounded half up, over two stages
  logic [1:0][1:0][WideW-1:0] rounded_q;
  logic [ShiftW-1:0] shift_round_q;
  cplx_t [1:0] bin_round_q;
  cplx_t [1:0] aligned_q;
  cplx_t [1:0] root_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      rounded_q[lane][0] <= WideW'(spec_q[lane].i) + half_q;
      rounded_q[lane][1] <= WideW'(spec_q[lane].q) + half_q;
    end
    shift_round_q <= shift_q;
    bin_round_q   <= bin_q;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      aligned_q[lane].i <= SampleW'($signed(rounded_q[lane][0]) >>> shift_round_q);
      aligned_q[lane].q <= SampleW'($signed(rounded_q[lane][1]) >>> shift_round_q);
    end
    root_q <= bin_round_q;
  end

  // products with the conjugate root, in three pieces of the root bin to meet the clock
  localparam int unsigned Pieces = 3;
  localparam int unsigned PieceW = 6;
  localparam int unsigned TopW = SampleW - (Pieces - 1) * PieceW;
  localparam int unsigned PartW = SampleW + PieceW + 1;

  typedef logic [Pieces-1:0][PartW-1:0] parts_t;

  function automatic parts_t product(input logic signed [SampleW-1:0] x,
                                     input logic signed [SampleW-1:0] g);
    parts_t part;
    for (int p = 0; p < Pieces - 1; p++) begin
      part[p] = PartW'(x) * PartW'($signed({1'b0, g[p*PieceW+:PieceW]}));
    end
    part[Pieces-1] = PartW'(x) * PartW'($signed(g[SampleW-1-:TopW]));
    return part;
  endfunction

  parts_t [1:0] prod_ii_q;
  parts_t [1:0] prod_qq_q;
  parts_t [1:0] prod_qi_q;
  parts_t [1:0] prod_iq_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      prod_ii_q[lane] <= product(aligned_q[lane].i, root_q[lane].i);
      prod_qq_q[lane] <= product(aligned_q[lane].q, root_q[lane].q);
      prod_qi_q[lane] <= product(aligned_q[lane].q, root_q[lane].i);
      prod_iq_q[lane] <= product(aligned_q[lane].i, root_q[lane].q);
    end
  end

  // sums below and above the rounding point; the low sum, with the rounding constant, only
  // carries into the result, and a difference can make it negative
  localparam int unsigned LowW = FracW + 5;
  localparam int unsigned HighW = SumW - FracW;

  typedef logic signed [LowW-1:0] low_t;
  typedef logic [HighW-1:0] high_t;

  function automatic logic [SumW-1:0] term(input logic [PartW-1:0] part, input int piece);
    return SumW'($signed(part)) << (piece * PieceW);
  endfunction

  localparam int unsigned CarryW = LowW - FracW;

  typedef logic signed [CarryW-1:0] carry_t;

  carry_t [1:0] carry_i_q;
  carry_t [1:0] carry_q_q;
  high_t  [1:0] high_i_q;
  high_t  [1:0] high_q_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      low_t low_i;
      low_t low_q;
      high_t high_i;
      high_t high_q;
      logic [SumW-1:0] plus_i;
      logic [SumW-1:0] plus_q;
      logic [SumW-1:0] minus_q;
      low_i  = low_t'(1 << (FracW - 1));
      low_q  = low_t'(1 << (FracW - 1));
      high_i = '0;
      high_q = '0;
      for (int p = 0; p < Pieces; p++) begin
        plus_i  = term(prod_ii_q[lane][p], p);
        low_i   = low_i + low_t'(plus_i[FracW-1:0]);
        high_i  = high_i + plus_i[SumW-1:FracW];
        plus_i  = term(prod_qq_q[lane][p], p);
        low_i   = low_i + low_t'(plus_i[FracW-1:0]);
        high_i  = high_i + plus_i[SumW-1:FracW];
        plus_q  = term(prod_qi_q[lane][p], p);
        low_q   = low_q + low_t'(plus_q[FracW-1:0]);
        high_q  = high_q + plus_q[SumW-1:FracW];
        minus_q = term(prod_iq_q[lane][p], p);
        low_q   = low_q - low_t'(minus_q[FracW-1:0]);
        high_q  = high_q - minus_q[SumW-1:FracW];
      end
      carry_i_q[lane] <= low_i[LowW-1:FracW];
      carry_q_q[lane] <= low_q[LowW-1:FracW];
      high_i_q[lane]  <= high_i;
      high_q_q[lane]  <= high_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      out_i[lane] <= OutW'(high_i_q[lane] + HighW'(carry_i_q[lane]));
      out_q[lane] <= OutW'(high_q_q[lane] + HighW'(carry_q_q[lane]));
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_first = first_q[Stages-1];
  assign out_short = short_q[Stages-1];

endmodule
