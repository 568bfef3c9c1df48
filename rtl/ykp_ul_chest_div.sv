module ykp_ul_chest_div #(
    parameter int unsigned NumW  = 76,
    parameter int unsigned DenW  = 31,
    parameter int unsigned QuotW = 40
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [NumW-1:0] numerator,
    input logic [DenW-1:0] denominator,
    output logic done,
    output logic [QuotW-1:0] quotient
);

  localparam int unsigned RemW = DenW + 1;
  localparam int unsigned HighW = NumW - QuotW;
  localparam int unsigned CountW = $clog2(QuotW / 2 + 1);

  // restoring division, two quotient bits per cycle; a quotient of 2^QuotW or more saturates
  logic running_q;
  logic [CountW-1:0] left_q;
  logic [RemW-1:0] rem_q;
  logic [QuotW-3:0] bits_q;
  logic [DenW-1:0] den_q;
  logic [QuotW-1:0] low_q;
  logic [HighW-1:0] high;

  assign high = numerator[NumW-1:QuotW];

  function automatic logic [RemW:0] trial(input logic [RemW-1:0] rem, input logic bit_in,
                                          input logic [DenW-1:0] den);
    logic [RemW:0] shifted;
    shifted = {rem, bit_in};
    if (shifted >= (RemW + 1)'(den)) return {1'b1, RemW'(shifted - (RemW + 1)'(den))};
    return {1'b0, shifted[RemW-1:0]};
  endfunction

  logic [RemW:0] first_step;
  logic [RemW:0] second_step;

  assign first_step  = trial(rem_q, low_q[QuotW-1], den_q);
  assign second_step = trial(first_step[RemW-1:0], low_q[QuotW-2], den_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        if ((HighW + 1)'(high) >= (HighW + 1)'(denominator)) begin
          done <= 1'b1;
        end else begin
          running_q <= 1'b1;
        end
      end else if (running_q && left_q == CountW'(1)) begin
        running_q <= 1'b0;
        done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      left_q <= CountW'(QuotW / 2);
      rem_q <= RemW'(high);
      den_q <= denominator;
      low_q <= numerator[QuotW-1:0];
      bits_q <= '0;
      quotient <= '1;
    end else if (running_q) begin
      left_q <= left_q - 1'b1;
      rem_q  <= second_step[RemW-1:0];
      low_q  <= low_q << 2;
      bits_q <= {bits_q[QuotW-5:0], first_step[RemW], second_step[RemW]};
      if (left_q == CountW'(1))
        quotient <= {bits_q[QuotW-3:0], first_step[RemW], second_step[RemW]};
    end
  end

endmodule
