module ykp_det_mult #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 32,
    parameter int unsigned PieceW = 8
) (
    input logic clk,
    input logic [AW-1:0] a,
    input logic [BW-1:0] b,
    output logic [AW+BW-1:0] product
);

  localparam int unsigned Pieces = (BW + PieceW - 1) / PieceW;
  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned PartW = AW + PieceW;
  localparam int unsigned LowW = ProdW / 2;
  localparam int unsigned HighW = ProdW - LowW;
  localparam int unsigned CarryW = $clog2(Pieces + 1);

  logic [AW-1:0] a_q;
  logic [Pieces*PieceW-1:0] b_q;
  logic [Pieces-1:0][PartW-1:0] part_q;
  logic [LowW-1:0] low_q;
  logic [CarryW-1:0] carry_q;
  logic [HighW-1:0] high_q;

  // operands and partial products of one byte of b each
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= (Pieces * PieceW)'(b);
    for (int p = 0; p < Pieces; p++) begin
      part_q[p] <= PartW'(a_q) * PartW'(b_q[p*PieceW+:PieceW]);
    end
  end

  // sums below and above the middle, then the carry of the low sum
  always_ff @(posedge clk) begin
    logic [LowW+CarryW-1:0] low;
    logic [HighW-1:0] high;
    logic [ProdW-1:0] term;
    low  = '0;
    high = '0;
    for (int p = 0; p < Pieces; p++) begin
      term = ProdW'(part_q[p]) << (p * PieceW);
      low  = low + (LowW + CarryW)'(term[LowW-1:0]);
      high = high + term[ProdW-1:LowW];
    end
    low_q   <= low[LowW-1:0];
    carry_q <= low[LowW+CarryW-1:LowW];
    high_q  <= high;
    product <= {high_q + HighW'(carry_q), low_q};
  end

endmodule
