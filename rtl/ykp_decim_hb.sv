module ykp_decim_hb
  import ykp_fe_coef_pkg::*;
#(
    parameter int unsigned Pairs = 2,
    parameter int unsigned InW = 16,
    parameter int unsigned OutW = 18,
    parameter int unsigned Shift = 15,
    parameter logic signed [Pairs-1:0][CoefW-1:0] Coef = '0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic                   in_ctx,
    input  logic                   in_first,
    input  logic                   in_short,
    input  logic signed [ InW-1:0] in_i,
    input  logic signed [ InW-1:0] in_q,
    output logic                   out_valid,
    output logic                   out_ctx,
    output logic                   out_first,
    output logic                   out_short,
    output logic signed [OutW-1:0] out_i,
    output logic signed [OutW-1:0] out_q
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned Taps = 4 * Pairs - 1;
  localparam int unsigned History = Taps - 1;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned PairW = InW + 1;
  localparam int unsigned ProductW = PairW + CoefW;
  localparam int unsigned AccW = ProductW + $clog2(Pairs + 1) + 1;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (Shift - 1);

  typedef struct packed {
    logic ctx;
    logic first;
    logic short_seq;
  } side_t;

  // sample history, newest first
  logic signed [InW-1:0] hist_i_q[Contexts][History];
  logic signed [InW-1:0] hist_q_q[Contexts][History];
  logic [Contexts-1:0] phase_q;
  logic signed [InW-1:0] tap_i[Taps];
  logic signed [InW-1:0] tap_q[Taps];
  logic emit;

  always_comb begin
    tap_i[0] = in_i;
    tap_q[0] = in_q;
    for (int t = 1; t < Taps; t++) begin
      tap_i[t] = in_first ? '0 : hist_i_q[in_ctx][t-1];
      tap_q[t] = in_first ? '0 : hist_q_q[in_ctx][t-1];
    end
  end

  assign emit = in_valid && (in_first || !phase_q[in_ctx]);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int t = 0; t < History; t++) begin
        hist_i_q[in_ctx][t] <= tap_i[t];
        hist_q_q[in_ctx][t] <= tap_q[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (in_valid) begin
      phase_q[in_ctx] <= in_first ? 1'b1 : !phase_q[in_ctx];
    end
  end

  // stage 1: symmetric pair sums
  logic [2:0] valid_q;
  side_t side_q[3];
  logic signed [PairW-1:0] pair_i_q[Pairs];
  logic signed [PairW-1:0] pair_q_q[Pairs];
  logic signed [InW-1:0] centre_i_q;
  logic signed [InW-1:0] centre_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], emit};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= '{ctx: in_ctx, first: in_first, short_seq: in_short};
    side_q[1] <= side_q[0];
    side_q[2] <= side_q[1];
  end

  // Both contexts are summed and the context and run start select the result, which keeps
  // these heavily loaded controls off the adder inputs.
  logic signed [PairW-1:0] ctx_pair_i[Contexts][Pairs];
  logic signed [PairW-1:0] ctx_pair_q[Contexts][Pairs];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      ctx_pair_i[c][0] = PairW'(in_i) + PairW'(hist_i_q[c][Taps-2]);
      ctx_pair_q[c][0] = PairW'(in_q) + PairW'(hist_q_q[c][Taps-2]);
      for (int k = 1; k < Pairs; k++) begin
        ctx_pair_i[c][k] = PairW'(hist_i_q[c][2*k-1]) + PairW'(hist_i_q[c][Taps-2-2*k]);
        ctx_pair_q[c][k] = PairW'(hist_q_q[c][2*k-1]) + PairW'(hist_q_q[c][Taps-2-2*k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int k = 0; k < Pairs; k++) begin
        if (in_first) begin
          pair_i_q[k] <= (k == 0) ? PairW'(in_i) : '0;
          pair_q_q[k] <= (k == 0) ? PairW'(in_q) : '0;
        end else begin
          pair_i_q[k] <= ctx_pair_i[in_ctx][k];
          pair_q_q[k] <= ctx_pair_q[in_ctx][k];
        end
      end
      centre_i_q <= tap_i[Centre];
      centre_q_q <= tap_q[Centre];
    end
  end

  // stage 2: products
  logic signed [ProductW-1:0] prod_i_q[Pairs];
  logic signed [ProductW-1:0] prod_q_q[Pairs];
  logic signed [InW-1:0] centre2_i_q;
  logic signed [InW-1:0] centre2_q_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Pairs; k++) begin
      prod_i_q[k] <= pair_i_q[k] * $signed(Coef[k]);
      prod_q_q[k] <= pair_q_q[k] * $signed(Coef[k]);
    end
    centre2_i_q <= centre_i_q;
    centre2_q_q <= centre_q_q;
  end

  // stage 3: sum with the centre tap of one half
  logic [ShiftedW-1:0] acc_i_q;
  logic [ShiftedW-1:0] acc_q_q;
  logic signed [AccW-1:0] acc_i_d;
  logic signed [AccW-1:0] acc_q_d;

  always_comb begin
    logic signed [AccW-1:0] sum_i;
    logic signed [AccW-1:0] sum_q;
    sum_i = (AccW'(centre2_i_q) <<< (CoefFrac - 1)) + Half;
    sum_q = (AccW'(centre2_q_q) <<< (CoefFrac - 1)) + Half;
    for (int k = 0; k < Pairs; k++) begin
      sum_i = sum_i + AccW'(prod_i_q[k]);
      sum_q = sum_q + AccW'(prod_q_q[k]);
    end
    acc_i_d = sum_i;
    acc_q_d = sum_q;
  end

  // bits below the output precision are dropped
  logic unused_fraction;
  assign unused_fraction = ^{acc_i_d[Shift-1:0], acc_q_d[Shift-1:0]};

  always_ff @(posedge clk) begin
    acc_i_q <= acc_i_d[AccW-1:Shift];
    acc_q_q <= acc_q_d[AccW-1:Shift];
  end

  // stage 4: shift and saturate
  function automatic logic signed [OutW-1:0] saturate(input logic [ShiftedW-1:0] shifted);
    if (shifted[ShiftedW-1:OutW-1] != {(ShiftedW - OutW + 1) {shifted[ShiftedW-1]}}) begin
      return {shifted[ShiftedW-1], {(OutW - 1) {!shifted[ShiftedW-1]}}};
    end
    return shifted[OutW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    out_ctx   <= side_q[2].ctx;
    out_first <= side_q[2].first;
    out_short <= side_q[2].short_seq;
    out_i     <= saturate(acc_i_q);
    out_q     <= saturate(acc_q_q);
  end

endmodule
