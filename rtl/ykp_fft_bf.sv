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

  // a + operand + carry, halved with ties to even when asked. the halved value
  // is (c + c[1]) / 2 for the exact c, formed from the halved operands and a
  // correction of 0 to 2 found from their two low bits, so that no increment
  // follows the carry chain
  function automatic sum_t combine(input sample_t a, input sample_t operand, input logic carry,
                                   input logic halve);
    logic [2:0] low;
    logic bit1;
    logic [1:0] correction;
    if (!halve) return sum_t'(a) + sum_t'(operand) + sum_t'({1'b0, carry});
    low = 3'(a[0]) + 3'(operand[0]) + 3'(carry);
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
  logic [PointW-1:0] index;
  logic [PointW-1:0] count_next;

  // the sample as the butterfly sees it, with its run control
  logic front_valid;
  logic front_first;
  logic front_last;
  logic front_sat;
  logic [MaskW-1:0] front_mask;
  cplx_t front_data;
  logic [1:0] second_q;
  logic second;
  logic last_of_run;
  logic at_delay;

  // operands of the sums and differences, with the -j turn and the inversion
  // for a difference already applied
  sample_t sum_i_operand;
  sample_t diff_i_operand;
  sample_t sum_q_operand;
  sample_t diff_q_operand;
  logic sum_q_carry;
  logic diff_q_carry;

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

  // position of the incoming sample in the frame
  assign index = in_first ? PointW'(0) : count_q;
  assign count_next = index + 1'b1;

  logic index_run_end;
  if (Delay > 1) begin : g_run_end
    assign index_run_end = &index[DelayLog2-1:0];
  end else begin : g_run_single
    assign index_run_end = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= count_next;
  end

  if (Rotate) begin : g_front
    // the input is registered with its operands already turned and inverted,
    // so that the turn and its select fan-out stay off the adders; this costs
    // one cycle of latency in each stage that turns
    logic rotate;
    assign rotate = index[DelayLog2+1] && index[DelayLog2];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        front_valid <= 1'b0;
        front_first <= 1'b0;
        front_last <= 1'b0;
        second_q <= '0;
        last_of_run <= 1'b0;
        at_delay <= 1'b0;
      end else begin
        front_valid <= in_valid;
        front_first <= in_valid && in_first;
        front_last  <= in_valid && in_last;
        if (in_valid) begin
          second_q <= {2{index[DelayLog2]}};
          last_of_run <= index[DelayLog2] && index_run_end;
          at_delay <= index == PointW'(Delay);
        end
      end
    end

    always_ff @(posedge clk) begin
      front_sat <= in_sat;
      front_mask <= in_mask;
      front_data <= in_data;
      sum_i_operand <= rotate ? in_data.q : in_data.i;
      diff_i_operand <= rotate ? ~in_data.q : ~in_data.i;
      sum_q_operand <= rotate ? ~in_data.i : in_data.q;
      diff_q_operand <= rotate ? in_data.i : ~in_data.q;
      sum_q_carry <= rotate;
      diff_q_carry <= !rotate;
    end

  end else begin : g_front
    // run control comes from registered copies of the count bits, not from
    // in_first, to keep the frame start off the datapath. frames are whole, so
    // the count is at a run boundary whenever in_first arrives
    assign front_valid = in_valid;
    assign front_first = in_first;
    assign front_last = in_last;
    assign front_sat = in_sat;
    assign front_mask = in_mask;
    assign front_data = in_data;
    assign sum_i_operand = in_data.i;
    assign diff_i_operand = ~in_data.i;
    assign sum_q_operand = in_data.q;
    assign diff_q_operand = ~in_data.q;
    assign sum_q_carry = 1'b0;
    assign diff_q_carry = 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) second_q <= '0;
      else if (in_valid) second_q <= {2{count_next[DelayLog2]}};
    end

    assign last_of_run = second_q[0] && index_run_end;

    assign at_delay = !in_first && (count_q == PointW'(Delay));
  end

  assign second = second_q[0];

  // halving and the stage mask of the frame, taken with its first sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halve_q <= '0;
      mask_q  <= '0;
    end else if (front_valid && front_first) begin
      halve_q <= {CopyCount{front_mask[0]}};
      mask_q  <= front_mask;
    end
  end

  assign out_mask = mask_q >> 1;

  // butterfly
  assign sum_i = combine(delayed.i, sum_i_operand, 1'b0, halve_q[0]);
  assign sum_q = combine(delayed.q, sum_q_operand, sum_q_carry, halve_q[1]);
  assign diff_i = combine(delayed.i, diff_i_operand, 1'b1, halve_q[2]);
  assign diff_q = combine(delayed.q, diff_q_operand, diff_q_carry, halve_q[3]);

  assign sum.i = clamp(sum_i);
  assign sum.q = clamp(sum_q);
  assign diff.i = clamp(diff_i);
  assign diff.q = clamp(diff_q);

  assign compute = front_valid && second;
  assign feedback = (front_valid && second_q[1]) ? diff : front_data;

  // saturation of the frame, handed on with its last output
  assign overflows = {overflow(sum_i), overflow(sum_q), overflow(diff_i), overflow(diff_q)};
  assign sat_now = compute && (|overflows);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 1'b0;
      frame_sat_q <= 1'b0;
    end else if (front_valid && front_last) begin
      sticky_q <= 1'b0;
      frame_sat_q <= sticky_q || sat_now || front_sat;
    end else if (sat_now) begin
      sticky_q <= 1'b1;
    end
  end

  assign out_sat = frame_sat_q;

  // the delay line only needs to run within two delays of an input
  always_ff @(posedge clk) begin
    if (!rst_n) recent_q <= '0;
    else if (front_valid) recent_q <= (DrainW + 1)'(2 * Delay);
    else if (recent_q != '0) recent_q <= recent_q - 1'b1;
  end

  assign active = front_valid || (recent_q != '0);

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
    else if (front_valid && last_of_run) drain_q <= DrainW'(Delay);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_pending_q <= 1'b0;
    else if (front_valid && front_last) last_pending_q <= 1'b1;
    else if (drain_q == DrainW'(1)) last_pending_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= compute || (drain_q != '0);
      out_first <= front_valid && at_delay;
      out_last  <= last_pending_q && (drain_q == DrainW'(1));
    end
  end

  always_ff @(posedge clk) begin
    out_data <= compute ? sum : delayed;
  end

endmodule
