module ykp_det_mult #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 32
) (
    input logic clk,
    input logic [AW-1:0] a,
    input logic [BW-1:0] b,
    output logic [AW+BW-1:0] product
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic [AW-1:0] a_q;
  logic [BW-1:0] b_q;
  logic [AW+LowW-1:0] low_q;
  logic [AW+HighW-1:0] high_q;

  // operands, split partial products, sum
  always_ff @(posedge clk) begin
    a_q <= a;
    b_q <= b;
    low_q <= a_q * b_q[LowW-1:0];
    high_q <= a_q * b_q[BW-1:LowW];
    product <= {high_q, {LowW{1'b0}}} + {{HighW{1'b0}}, low_q};
  end

endmodule
