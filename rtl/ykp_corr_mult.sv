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

  localparam int unsigned Stages = 5;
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

  // products with the conjugate root, in two halves of the root bin to meet the clock
  localparam int unsigned SplitW = SampleW / 2;
  localparam int unsigned PartW = SampleW + SplitW + 1;

  function automatic logic [1:0][PartW-1:0] product(input logic signed [SampleW-1:0] x,
                                                    input logic signed [SampleW-1:0] g);
    logic [1:0][PartW-1:0] part;
    part[1] = PartW'(x) * PartW'($signed(g[SampleW-1:SplitW]));
    part[0] = PartW'(x) * PartW'($signed({1'b0, g[SplitW-1:0]}));
    return part;
  endfunction

  function automatic logic signed [SumW-1:0] join_halves(input logic [1:0][PartW-1:0] part);
    return (SumW'($signed(part[1])) <<< SplitW) + SumW'($signed(part[0]));
  endfunction

  logic [1:0][1:0][PartW-1:0] prod_ii_q;
  logic [1:0][1:0][PartW-1:0] prod_qq_q;
  logic [1:0][1:0][PartW-1:0] prod_qi_q;
  logic [1:0][1:0][PartW-1:0] prod_iq_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      prod_ii_q[lane] <= product(aligned_q[lane].i, root_q[lane].i);
      prod_qq_q[lane] <= product(aligned_q[lane].q, root_q[lane].q);
      prod_qi_q[lane] <= product(aligned_q[lane].q, root_q[lane].i);
      prod_iq_q[lane] <= product(aligned_q[lane].i, root_q[lane].q);
    end
  end

  // sum and round half up
  logic signed [1:0][SumW-1:0] sum_i;
  logic signed [1:0][SumW-1:0] sum_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      sum_i[lane] = (join_halves(prod_ii_q[lane]) + join_halves(prod_qq_q[lane]) +
                     SumW'(1 << (FracW - 1))) >>> FracW;
      sum_q[lane] = (join_halves(prod_qi_q[lane]) - join_halves(prod_iq_q[lane]) +
                     SumW'(1 << (FracW - 1))) >>> FracW;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      out_i[lane] <= OutW'(sum_i[lane]);
      out_q[lane] <= OutW'(sum_q[lane]);
    end
  end

  assign out_valid = valid_q[Stages-1];
  assign out_first = first_q[Stages-1];
  assign out_short = short_q[Stages-1];

endmodule
