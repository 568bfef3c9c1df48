module ykp_decim_taps #(
    parameter int unsigned Pairs = 2,
    parameter int unsigned InW   = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_ctx,
    input  logic                           in_first,
    input  logic                           in_short,
    input  logic signed [  InW-1:0]        in_i,
    input  logic signed [  InW-1:0]        in_q,
    output logic                           emit_valid,
    output logic                           emit_ctx,
    output logic                           emit_first,
    output logic                           emit_short,
    output logic        [Pairs-1:0][InW:0] pair_i,
    output logic        [Pairs-1:0][InW:0] pair_q,
    output logic signed [  InW-1:0]        centre_i,
    output logic signed [  InW-1:0]        centre_q
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned Taps = 4 * Pairs - 1;
  localparam int unsigned History = Taps - 1;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned PairW = InW + 1;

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

  // symmetric pair sums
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
    if (!rst_n) begin
      emit_valid <= 1'b0;
    end else begin
      emit_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      emit_ctx   <= in_ctx;
      emit_first <= in_first;
      emit_short <= in_short;
      for (int k = 0; k < Pairs; k++) begin
        if (in_first) begin
          pair_i[k] <= (k == 0) ? PairW'(in_i) : '0;
          pair_q[k] <= (k == 0) ? PairW'(in_q) : '0;
        end else begin
          pair_i[k] <= ctx_pair_i[in_ctx][k];
          pair_q[k] <= ctx_pair_q[in_ctx][k];
        end
      end
      centre_i <= tap_i[Centre];
      centre_q <= tap_q[Centre];
    end
  end

endmodule
