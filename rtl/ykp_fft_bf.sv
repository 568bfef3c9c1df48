module ykp_fft_bf
  import ykp_pkg::*;
#(
    parameter int unsigned Delay = 512,
    parameter bit Rotate = 1'b0,
    parameter int unsigned MaskW = 10
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic              in_first,
    input  logic              in_last,
    input  logic              in_sat,
    input  logic  [MaskW-1:0] in_mask,
    input  cplx_t             in_data,
    output logic              out_valid,
    output logic              out_first,
    output logic              out_last,
    output logic              out_sat,
    output logic  [MaskW-1:0] out_mask,
    output cplx_t             out_data
);

  localparam int unsigned DelayLog2 = (Delay > 1) ? $clog2(Delay) : 0;
  localparam int unsigned DrainW = DelayLog2 + 1;
  localparam int unsigned SumW = SampleW + 1;
  localparam int unsigned CopyCount = 4;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SampleW-1:0] sample_t;

  // a + b or a - b, halved with ties to even when asked. the halved value is
  // (c + c[1]) / 2 for the exact c, formed from the halved operands and a
  // correction of 0 to 2 found from their two low bits, so that no increment
  // follows the carry chain
  function automatic sum_t combine(input sample_t a, input sample_t b, input logic subtract,
                                   input logic halve);
    sample_t operand;
    logic [2:0] low;
    logic bit1;
    logic [1:0] correction;
    operand = subtract ? ~b : b;
    if (!halve) return sum_t'(a) + sum_t'(operand) + sum_t'({1'b0, subtract});
    low = 3'(a[0]) + 3'(operand[0]) + 3'(subtract);
    bit1 = a[1] ^ operand[1] ^ low[1];
    correction = 2'((low + 3'(bit1)) >> 1);
    return (sum_t'(a) >>> 1) + (sum_t'(operand) >>> 1) + sum_t'({1'b0, correction});
  endfunction

  function automatic logic overflow(input sum_t value);
    return value[SumW-1] != value[SumW-2];
  endfunction

  function automatic sample_t clamp(input sum_t value);
    if (!overflow(value)) return sample_t'(value);
    return value[SumW-1] ? {1'b1, {(SampleW - 1) {1'b0}}} : {1'b0, {(SampleW - 1) {1'b1}}};
  endfunction

  logic [PointW-1:0] count_q;
  logic [1:0] second_q;
  logic [CopyCount-1:0] rotate_q;
  logic second;
  logic rotate;
  logic last_of_run;
  logic [DrainW-1:0] drain_q;
  logic [DrainW:0] recent_q;
  logic active;
  logic [CopyCount-1:0] halve_q;
  logic [MaskW-1:0] mask_q;

  cplx_t delayed;
  cplx_t feedback;
  cplx_t sum;
  cplx_t diff;
  sum_t sum_i;
  sum_t sum_q;
  sum_t diff_i;
  sum_t diff_q;
  logic [3:0] overflows;
  logic compute;
  logic sat_now;
  logic sticky_q;
  logic frame_sat_q;
  logic last_pending_q;
  logic signed [SampleW-1:0] other_i;
  logic signed [SampleW-1:0] other_q;

  // position of the next input in the frame
  logic [PointW-1:0] count_next;
  assign count_next = (in_first ? PointW'(0) : count_q) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= count_next;
  end

  // run control comes from registered copies of the count bits, not from
  // in_first, to keep the frame start off the datapath. frames are whole, so
  // the count is at a run boundary whenever in_first arrives

  always_ff @(posedge clk) begin
    if (!rst_n) second_q <= '0;
    else if (in_valid) second_q <= {2{count_next[DelayLog2]}};
  end

  if (Rotate) begin : g_rotate
    always_ff @(posedge clk) begin
      if (!rst_n) rotate_q <= '0;
      else if (in_valid) rotate_q <= {CopyCount{count_next[DelayLog2+1] && count_next[DelayLog2]}};
    end
  end else begin : g_plain
    assign rotate_q = '0;
  end

  assign second = second_q[0];
  assign rotate = rotate_q[0];

  if (Delay > 1) begin : g_run_end
    assign last_of_run = second & (&count_q[DelayLog2-1:0]);
  end else begin : g_run_single
    assign last_of_run = second;
  end

  // halving and the stage mask of the frame, taken with its first sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halve_q <= '0;
      mask_q  <= '0;
    end else if (in_valid && in_first) begin
      halve_q <= {CopyCount{in_mask[0]}};
      mask_q  <= in_mask;
    end
  end

  assign out_mask = mask_q >> 1;

  // butterfly, with the input turned by -j where rotate is set
  assign other_i = rotate_q[1] ? in_data.q : in_data.i;
  assign other_q = rotate_q[2] ? in_data.i : in_data.q;
  assign sum_i = combine(delayed.i, other_i, 1'b0, halve_q[0]);
  assign sum_q = combine(delayed.q, other_q, rotate, halve_q[1]);
  assign diff_i = combine(delayed.i, other_i, 1'b1, halve_q[2]);
  assign diff_q = combine(delayed.q, other_q, !rotate_q[3], halve_q[3]);

  assign sum.i = clamp(sum_i);
  assign sum.q = clamp(sum_q);
  assign diff.i = clamp(diff_i);
  assign diff.q = clamp(diff_q);

  assign compute = in_valid && second;
  assign feedback = (in_valid && second_q[1]) ? diff : in_data;

  // saturation of the frame, handed on with its last output
  assign overflows = {overflow(sum_i), overflow(sum_q), overflow(diff_i), overflow(diff_q)};
  assign sat_now = compute && (|overflows);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 1'b0;
      frame_sat_q <= 1'b0;
    end else if (in_valid && in_last) begin
      sticky_q <= 1'b0;
      frame_sat_q <= sticky_q || sat_now || in_sat;
    end else if (sat_now) begin
      sticky_q <= 1'b1;
    end
  end

  assign out_sat = frame_sat_q;

  // the delay line only needs to run within two delays of an input
  always_ff @(posedge clk) begin
    if (!rst_n) recent_q <= '0;
    else if (in_valid) recent_q <= (DrainW + 1)'(2 * Delay);
    else if (recent_q != '0) recent_q <= recent_q - 1'b1;
  end

  assign active = in_valid || (recent_q != '0);

  ykp_fft_delay #(
      .Delay(Delay),
      .Width(CplxW)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .in_data(feedback),
      .out_data(delayed)
  );

  // differences leave the delay line in the cycles after each second run
  always_ff @(posedge clk) begin
    if (!rst_n) drain_q <= '0;
    else if (in_valid && last_of_run) drain_q <= DrainW'(Delay);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_pending_q <= 1'b0;
    else if (in_valid && in_last) last_pending_q <= 1'b1;
    else if (drain_q == DrainW'(1)) last_pending_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= compute || (drain_q != '0);
      out_first <= in_valid && !in_first && (count_q == PointW'(Delay));
      out_last  <= last_pending_q && (drain_q == DrainW'(1));
    end
  end

  always_ff @(posedge clk) begin
    out_data <= compute ? sum : delayed;
  end

endmodule
