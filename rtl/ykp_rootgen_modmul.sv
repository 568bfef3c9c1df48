module ykp_rootgen_modmul
  import ykp_pkg::*;
#(
    parameter int unsigned ValueW = NzcW + 1
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [ValueW-1:0] multiplicand,
    input logic [ValueW-1:0] multiplier,
    input logic [ValueW-1:0] modulus,
    output logic busy,
    output logic done,
    output logic [ValueW-1:0] product
);

  localparam int unsigned SumW = ValueW + 2;
  localparam int unsigned StepCountW = $clog2(ValueW + 1);

  logic [ValueW-1:0] multiplicand_q;
  logic [ValueW-1:0] multiplier_q;
  logic [ValueW-1:0] modulus_q;
  logic [StepCountW-1:0] count_q;
  logic [SumW-1:0] doubled;
  logic [ValueW-1:0] reduced;

  // one multiplier bit per cycle, msb first, reduced to below the modulus
  assign doubled = {1'b0, product, 1'b0} + (multiplier_q[ValueW-1] ? {2'b00, multiplicand_q} : '0);

  always_comb begin
    if (doubled >= {1'b0, modulus_q, 1'b0}) reduced = ValueW'(doubled - {1'b0, modulus_q, 1'b0});
    else if (doubled >= {2'b00, modulus_q}) reduced = ValueW'(doubled - {2'b00, modulus_q});
    else reduced = doubled[ValueW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      count_q <= '0;
      product <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        count_q <= StepCountW'(ValueW);
        product <= '0;
      end else if (busy) begin
        product <= reduced;
        count_q <= count_q - 1'b1;
        if (count_q == StepCountW'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      multiplicand_q <= multiplicand;
      multiplier_q <= multiplier;
      modulus_q <= modulus;
    end else if (busy) begin
      multiplier_q <= {multiplier_q[ValueW-2:0], 1'b0};
    end
  end

endmodule
