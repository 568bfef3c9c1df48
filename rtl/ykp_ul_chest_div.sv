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

  // each trial subtraction is split in halves, the upper half formed for both borrows
  localparam int unsigned LowW = TrialW / 2;
  localparam int unsigned UpW = TrialW - LowW;

  logic [TrialW-1:0] shifted;
  logic [2:0][TrialW-1:0] trial_den;
  logic [2:0][UpW:0] trial_up_plus1_q;
  logic [2:0] below;
  logic [2:0][RemW-1:0] trial_rem;
  logic [1:0] digit;
  logic [RemW-1:0] rem_next;

  assign shifted   = {rem_q, low_q[QuotW-1:QuotW-2]};
  assign trial_den = {den3_q, den2_q, den1_q};

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      logic [ LowW:0] low;
      logic [  UpW:0] up_plain;
      logic [UpW+1:0] up_borrow;
      low = {1'b0, shifted[LowW-1:0]} - {1'b0, trial_den[t][LowW-1:0]};
      up_plain = {1'b0, shifted[TrialW-1:LowW]} - {1'b0, trial_den[t][TrialW-1:LowW]};
      up_borrow = {2'b0, shifted[TrialW-1:LowW]} - {1'b0, trial_up_plus1_q[t]};
      if (low[LowW]) begin
        below[t] = up_borrow[UpW+1];
        trial_rem[t] = RemW'({up_borrow[UpW-1:0], low[LowW-1:0]});
      end else begin
        below[t] = up_plain[UpW];
        trial_rem[t] = RemW'({up_plain[UpW-1:0], low[LowW-1:0]});
      end
    end
  end

  always_comb begin
    if (!below[2]) begin
      digit = 2'd3;
      rem_next = trial_rem[2];
    end else if (!below[1]) begin
      digit = 2'd2;
      rem_next = trial_rem[1];
    end else if (!below[0]) begin
      digit = 2'd1;
      rem_next = trial_rem[0];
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
      trial_up_plus1_q[0] <= (UpW + 1)'(denominator >> LowW) + (UpW + 1)'(1);
      trial_up_plus1_q[1] <= (UpW + 1)'((TrialW'(denominator) << 1) >> LowW) + (UpW + 1)'(1);
      trial_up_plus1_q[2] <= (UpW + 1)'(denominator3 >> LowW) + (UpW + 1)'(1);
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
