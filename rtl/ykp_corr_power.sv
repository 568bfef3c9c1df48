module ykp_corr_power
  import ykp_pkg::*;
#(
    parameter int unsigned DataW = 20,
    parameter int unsigned PdpShift = 0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic [1:0][DataW-1:0] in_i,
    input logic [1:0][DataW-1:0] in_q,
    output logic tr_start,
    output logic tr_parity,
    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic out_parity,
    output logic [WordAddrW-1:0] out_addr,
    output pdp_t [1:0] out_point
);

  localparam int unsigned PosW = 9;
  localparam int unsigned SquareW = 2 * DataW;
  localparam int unsigned PowerW = SquareW + 1;
  localparam int unsigned LastLong = FftLong / 2 - 1;
  localparam int unsigned LastShort = FftShort / 2 - 1;
  localparam int unsigned Round = (PdpShift > 0) ? (1 << (PdpShift - 1)) : 0;

  typedef struct packed {
    logic valid;
    logic odd;
    logic pair_first;
    logic last;
    logic parity;
    logic [WordAddrW-1:0] base;
  } tag_t;

  // position and context slot of each output pair
  logic [PosW-1:0] count_q;
  logic [PosW-1:0] pos;
  logic parity_q;
  logic parity;

  assign pos = in_first ? '0 : count_q;
  assign parity = in_first ? !parity_q : parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      parity_q <= 1'b0;
    end else if (in_valid) begin
      count_q  <= pos + PosW'(1);
      parity_q <= parity;
    end
  end

  assign tr_start  = in_valid & in_first;
  assign tr_parity = !parity_q;

  // outputs arrive in bit-reversed order of the half-size transforms
  function automatic logic [PosW-1:0] reverse(input logic [PosW-1:0] value, input logic short_seq);
    logic [PosW-1:0] result;
    result = '0;
    for (int b = 0; b < PosW; b++) result[PosW-1-b] = value[b];
    return short_seq ? (result >> 2) : result;
  endfunction

  tag_t in_tag;
  logic [PosW-1:0] pair_pos;
  logic [PosW-1:0] pair_reversed;

  assign pair_pos = {pos[PosW-1:1], 1'b0};
  assign pair_reversed = reverse(pair_pos, in_short);
  assign in_tag = '{
          valid: in_valid,
          odd: pos[0],
          pair_first: (pos == PosW'(1)),
          last: (pos == (in_short ? PosW'(LastShort) : PosW'(LastLong))),
          parity: parity,
          base: {pair_reversed[WordAddrW-2:0], 1'b0}
      };

  // squares, from partial products of the upper and lower halves to meet the clock
  localparam int unsigned LowW = DataW / 2;
  localparam int unsigned PartW = 2 * LowW + 2;

  typedef struct packed {
    logic [PartW-1:0] high;
    logic [PartW-1:0] middle;
    logic [PartW-1:0] low;
  } parts_t;

  function automatic parts_t parts(input logic signed [DataW-1:0] value);
    parts_t result;
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
    high = PartW'($signed(value[DataW-1:LowW]));
    low = PartW'($signed({1'b0, value[LowW-1:0]}));
    result.high = high * high;
    result.middle = high * low;
    result.low = low * low;
    return result;
  endfunction

  tag_t square_tag_q;
  parts_t [1:0] square_i_q;
  parts_t [1:0] square_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) square_tag_q <= '0;
    else square_tag_q <= in_tag;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      square_i_q[lane] <= parts(in_i[lane]);
      square_q_q[lane] <= parts(in_q[lane]);
    end
  end

  // partial products summed below and above bit Split, then joined; rounding enters the low sum
  localparam int unsigned Split = 2 * LowW;
  localparam int unsigned LowSumW = Split + 3;
  localparam int unsigned HighSumW = PowerW - Split;

  function automatic logic [2:0][PowerW-1:0] terms(input parts_t part);
    logic [2:0][PowerW-1:0] result;
    result[0] = PowerW'($signed(part.high)) << Split;
    result[1] = PowerW'($signed(part.middle)) << (LowW + 1);
    result[2] = PowerW'($signed(part.low));
    return result;
  endfunction

  tag_t split_tag_q;
  logic [1:0][LowSumW-1:0] low_sum_q;
  logic [1:0][HighSumW-1:0] high_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) split_tag_q <= '0;
    else split_tag_q <= square_tag_q;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [5:0][PowerW-1:0] term;
      logic [LowSumW-1:0] low_sum;
      logic [HighSumW-1:0] high_sum;
      term = {terms(square_i_q[lane]), terms(square_q_q[lane])};
      low_sum = LowSumW'(Round);
      high_sum = '0;
      for (int t = 0; t < 6; t++) begin
        low_sum  = low_sum + LowSumW'(term[t][Split-1:0]);
        high_sum = high_sum + term[t][PowerW-1:Split];
      end
      low_sum_q[lane]  <= low_sum;
      high_sum_q[lane] <= high_sum;
    end
  end

  // point value, rounded half up and saturated
  tag_t point_tag_q;
  pdp_t [1:0] point_q;
  logic [1:0][PowerW-1:0] power;
  logic [1:0][PowerW-1:0] scaled;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      power[lane] = {
        high_sum_q[lane] + HighSumW'(low_sum_q[lane][LowSumW-1:Split]), low_sum_q[lane][Split-1:0]
      };
      scaled[lane] = power[lane] >> PdpShift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) point_tag_q <= '0;
    else point_tag_q <= split_tag_q;
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      point_q[lane] <= (scaled[lane] > PowerW'({PdpW{1'b1}})) ? {PdpW{1'b1}} : PdpW'(scaled[lane]);
    end
  end

  // pair points n and n + M/2: even outputs first, odd outputs one cycle later
  pdp_t even_hold_q;
  pdp_t odd_hold_q;
  pdp_t odd_next_q;
  logic pending_q;
  logic pending_last_q;
  logic pending_parity_q;
  logic [WordAddrW-1:0] pending_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_last_q <= 1'b0;
      pending_parity_q <= 1'b0;
      pending_addr_q <= '0;
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last <= 1'b0;
      out_parity <= 1'b0;
      out_addr <= '0;
    end else begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
      pending_q <= 1'b0;
      if (point_tag_q.valid && point_tag_q.odd) begin
        out_valid <= 1'b1;
        out_first <= point_tag_q.pair_first;
        out_parity <= point_tag_q.parity;
        out_addr <= point_tag_q.base;
        pending_q <= 1'b1;
        pending_last_q <= point_tag_q.last;
        pending_parity_q <= point_tag_q.parity;
        pending_addr_q <= point_tag_q.base | WordAddrW'(1);
      end else if (pending_q) begin
        out_valid  <= 1'b1;
        out_last   <= pending_last_q;
        out_parity <= pending_parity_q;
        out_addr   <= pending_addr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (point_tag_q.valid && !point_tag_q.odd) begin
      even_hold_q <= point_q[0];
      odd_hold_q  <= point_q[1];
    end
    if (point_tag_q.valid && point_tag_q.odd) begin
      out_point  <= {point_q[0], even_hold_q};
      odd_next_q <= point_q[1];
    end else if (pending_q) begin
      out_point <= {odd_next_q, odd_hold_q};
    end
  end

  logic unused_pair;
  assign unused_pair = ^{pair_reversed[PosW-1:WordAddrW-1]};

endmodule
