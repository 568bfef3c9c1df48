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
    input logic [DenW+1:0] denominator3,
    output logic done,
    output logic [QuotW-1:0] quotient
);

  localparam int unsigned RemW = DenW + 1;
  localparam int unsigned TrialW = RemW + 2;
  localparam int unsigned HighW = NumW - QuotW;
  localparam int unsigned CountW = $clog2(QuotW / 2 + 1);

  // restoring division, two quotient bits per cycle from three trial subtractions side by side;
  // a quotient of 2^QuotW or more saturates
  logic running_q;
  logic [CountW-1:0] left_q;
  logic [RemW-1:0] rem_q;
  logic [QuotW-3:0] bits_q;
  logic [TrialW-1:0] den1_q;
  logic [TrialW-1:0] den2_q;
  logic [TrialW-1:0] den3_q;
  logic [QuotW-1:0] low_q;
  logic [HighW-1:0] high;

  assign high = numerator[NumW-1:QuotW];

  logic [TrialW-1:0] shifted;
  logic [TrialW:0] minus1;
  logic [TrialW:0] minus2;
  logic [TrialW:0] minus3;
  logic [1:0] digit;
  logic [RemW-1:0] rem_next;

  assign shifted = {rem_q, low_q[QuotW-1:QuotW-2]};
  assign minus1  = {1'b0, shifted} - {1'b0, den1_q};
  assign minus2  = {1'b0, shifted} - {1'b0, den2_q};
  assign minus3  = {1'b0, shifted} - {1'b0, den3_q};

  always_comb begin
    if (!minus3[TrialW]) begin
      digit = 2'd3;
      rem_next = RemW'(minus3);
    end else if (!minus2[TrialW]) begin
      digit = 2'd2;
      rem_next = RemW'(minus2);
    end else if (!minus1[TrialW]) begin
      digit = 2'd1;
      rem_next = RemW'(minus1);
    end else begin
      digit = 2'd0;
      rem_next = RemW'(shifted);
    end
  end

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
      den1_q <= TrialW'(denominator);
      den2_q <= TrialW'(denominator) << 1;
      den3_q <= TrialW'(denominator3);
      low_q <= numerator[QuotW-1:0];
      bits_q <= '0;
      quotient <= '1;
    end else if (running_q) begin
      left_q <= left_q - 1'b1;
      rem_q  <= rem_next;
      low_q  <= low_q << 2;
      bits_q <= {bits_q[QuotW-5:0], digit};
      if (left_q == CountW'(1)) quotient <= {bits_q, digit};
    end
  end

endmodule
