module ykp_decim_mid
  import ykp_fe_coef_pkg::*;
#(
    parameter int unsigned W = 18,
    parameter int unsigned Shift = 17
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic                in_ctx,
    input  logic                in_first,
    input  logic                in_short,
    input  logic signed [W-1:0] in_i,
    input  logic signed [W-1:0] in_q,
    output logic                out_valid,
    output logic                out_ctx,
    output logic                out_first,
    output logic                out_short,
    output logic signed [W-1:0] out_i,
    output logic signed [W-1:0] out_q
);

  localparam int unsigned TwoPairs = 2;
  localparam int unsigned ThreePairs = 3;
  localparam int unsigned PairW = W + 1;
  localparam int unsigned ProductW = PairW + CoefW;
  localparam int unsigned AccW = ProductW + 3;
  localparam int unsigned ShiftedW = AccW - Shift;
  localparam int unsigned StepW = 2;
  localparam int unsigned TwoDepth = 4;
  localparam int unsigned ThreeDepth = 2;
  localparam logic signed [AccW-1:0] Half = AccW'(1) <<< (Shift - 1);

  typedef struct packed {
    logic ctx;
    logic first;
    logic short_seq;
    logic signed [W-1:0] centre_i;
    logic signed [W-1:0] centre_q;
    logic [ThreePairs-1:0][PairW-1:0] pair_i;
    logic [ThreePairs-1:0][PairW-1:0] pair_q;
  } item_t;

  // stage 2 pair sums, from the first halfband
  logic two_valid;
  item_t two_item;
  logic [TwoPairs-1:0][PairW-1:0] two_pair_i;
  logic [TwoPairs-1:0][PairW-1:0] two_pair_q;

  ykp_decim_taps #(
      .Pairs(TwoPairs),
      .InW  (W)
  ) u_taps2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ctx    (in_ctx),
      .in_first  (in_first),
      .in_short  (in_short),
      .in_i      (in_i),
      .in_q      (in_q),
      .emit_valid(two_valid),
      .emit_ctx  (two_item.ctx),
      .emit_first(two_item.first),
      .emit_short(two_item.short_seq),
      .pair_i    (two_pair_i),
      .pair_q    (two_pair_q),
      .centre_i  (two_item.centre_i),
      .centre_q  (two_item.centre_q)
  );

  assign two_item.pair_i = {{PairW{1'b0}}, two_pair_i};
  assign two_item.pair_q = {{PairW{1'b0}}, two_pair_q};

  // stage 3 pair sums, from this unit's own stage 2 results
  logic mid_valid;
  logic result_ctx_q;
  logic result_first_q;
  logic result_short_q;
  logic signed [W-1:0] result_i_q;
  logic signed [W-1:0] result_q_q;
  logic three_valid;
  item_t three_item;

  ykp_decim_taps #(
      .Pairs(ThreePairs),
      .InW  (W)
  ) u_taps3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mid_valid),
      .in_ctx    (result_ctx_q),
      .in_first  (result_first_q),
      .in_short  (result_short_q),
      .in_i      (result_i_q),
      .in_q      (result_q_q),
      .emit_valid(three_valid),
      .emit_ctx  (three_item.ctx),
      .emit_first(three_item.first),
      .emit_short(three_item.short_seq),
      .pair_i    (three_item.pair_i),
      .pair_q    (three_item.pair_q),
      .centre_i  (three_item.centre_i),
      .centre_q  (three_item.centre_q)
  );

  // queues of waiting outputs
  item_t two_head;
  item_t three_head;
  logic  two_empty;
  logic  three_empty;
  logic  two_pop;
  logic  three_pop;
  logic  unused_two_full;
  logic  unused_three_full;

  ykp_fe_fifo #(
      .Width($bits(item_t)),
      .Depth(TwoDepth)
  ) u_two_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (two_valid),
      .push_data(two_item),
      .pop      (two_pop),
      .pop_data (two_head),
      .empty    (two_empty),
      .full     (unused_two_full)
  );

  ykp_fe_fifo #(
      .Width($bits(item_t)),
      .Depth(ThreeDepth)
  ) u_three_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (three_valid),
      .push_data(three_item),
      .pop      (three_pop),
      .pop_data (three_head),
      .empty    (three_empty),
      .full     (unused_three_full)
  );

  // engine: one pair product per cycle; stage 3 goes first, as it drains the unit
  logic busy_q;
  logic stage3_q;
  logic [StepW-1:0] step_q;
  item_t item_q;
  logic last_step;
  logic take;

  assign last_step = (step_q == (stage3_q ? StepW'(ThreePairs - 1) : StepW'(TwoPairs - 1)));
  assign take = !(two_empty && three_empty) && (!busy_q || last_step);
  assign three_pop = take && !three_empty;
  assign two_pop = take && three_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      stage3_q <= 1'b0;
      step_q   <= '0;
    end else if (take) begin
      busy_q   <= 1'b1;
      stage3_q <= !three_empty;
      step_q   <= '0;
    end else if (busy_q) begin
      busy_q <= !last_step;
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      item_q <= three_empty ? two_head : three_head;
    end
  end

  // operand registers
  typedef struct packed {
    logic valid;
    logic first_step;
    logic last_step;
    logic stage3;
    logic ctx;
    logic first;
    logic short_seq;
  } side_t;

  side_t op_side_q;
  logic signed [PairW-1:0] op_i_q;
  logic signed [PairW-1:0] op_q_q;
  logic signed [CoefW-1:0] op_coef_q;
  logic signed [W-1:0] op_centre_i_q;
  logic signed [W-1:0] op_centre_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_side_q <= '0;
    end else begin
      op_side_q <= '{
          valid: busy_q,
          first_step: (step_q == '0),
          last_step: last_step,
          stage3: stage3_q,
          ctx: item_q.ctx,
          first: item_q.first,
          short_seq: item_q.short_seq
      };
    end
  end

  always_ff @(posedge clk) begin
    op_i_q <= item_q.pair_i[step_q];
    op_q_q <= item_q.pair_q[step_q];
    op_coef_q <= stage3_q ? HalfbandCoef3[step_q] : HalfbandCoef2[step_q[0]];
    if (busy_q && step_q == '0) begin
      op_centre_i_q <= item_q.centre_i;
      op_centre_q_q <= item_q.centre_q;
    end
  end

  // products, two register stages
  logic signed [ProductW-1:0] prod_i;
  logic signed [ProductW-1:0] prod_q;

  ykp_fe_mult #(
      .AW(PairW),
      .BW(CoefW)
  ) u_mult_i (
      .clk    (clk),
      .a      (op_i_q),
      .b      (op_coef_q),
      .product(prod_i)
  );

  ykp_fe_mult #(
      .AW(PairW),
      .BW(CoefW)
  ) u_mult_q (
      .clk    (clk),
      .a      (op_q_q),
      .b      (op_coef_q),
      .product(prod_q)
  );

  // The centre sample is held once per output, at the first step, because a new output can
  // start two cycles after the previous one.
  side_t partial_side_q;
  side_t prod_side_q;
  logic signed [W-1:0] partial_centre_i_q;
  logic signed [W-1:0] partial_centre_q_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partial_side_q <= '0;
      prod_side_q <= '0;
    end else begin
      partial_side_q <= op_side_q;
      prod_side_q <= partial_side_q;
    end
  end

  always_ff @(posedge clk) begin
    if (op_side_q.valid && op_side_q.first_step) begin
      partial_centre_i_q <= op_centre_i_q;
      partial_centre_q_q <= op_centre_q_q;
    end
  end

  // accumulate the products onto the centre tap of one half
  logic signed [AccW-1:0] acc_i_q;
  logic signed [AccW-1:0] acc_q_q;
  logic signed [AccW-1:0] base_i;
  logic signed [AccW-1:0] base_q;
  logic done_q;
  logic done_stage3_q;
  logic done_ctx_q;
  logic done_first_q;
  logic done_short_q;

  assign base_i = prod_side_q.first_step ?
      (AccW'(partial_centre_i_q) <<< (CoefFrac - 1)) + Half : acc_i_q;
  assign base_q = prod_side_q.first_step ?
      (AccW'(partial_centre_q_q) <<< (CoefFrac - 1)) + Half : acc_q_q;

  always_ff @(posedge clk) begin
    if (prod_side_q.valid) begin
      acc_i_q <= base_i + AccW'(prod_i);
      acc_q_q <= base_q + AccW'(prod_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= prod_side_q.valid && prod_side_q.last_step;
    end
  end

  always_ff @(posedge clk) begin
    done_stage3_q <= prod_side_q.stage3;
    done_ctx_q <= prod_side_q.ctx;
    done_first_q <= prod_side_q.first;
    done_short_q <= prod_side_q.short_seq;
  end

  // shift and saturate
  function automatic logic signed [W-1:0] saturate(input logic [ShiftedW-1:0] shifted);
    if (shifted[ShiftedW-1:W-1] != {(ShiftedW - W + 1) {shifted[ShiftedW-1]}}) begin
      return {shifted[ShiftedW-1], {(W - 1) {!shifted[ShiftedW-1]}}};
    end
    return shifted[W-1:0];
  endfunction

  // bits below the output precision are dropped
  logic unused_fraction;
  assign unused_fraction = ^{acc_i_q[Shift-1:0], acc_q_q[Shift-1:0]};

  logic result_valid_q;
  logic result_stage3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= done_q;
    end
  end

  always_ff @(posedge clk) begin
    result_stage3_q <= done_stage3_q;
    result_ctx_q <= done_ctx_q;
    result_first_q <= done_first_q;
    result_short_q <= done_short_q;
    result_i_q <= saturate(acc_i_q[AccW-1:Shift]);
    result_q_q <= saturate(acc_q_q[AccW-1:Shift]);
  end

  assign mid_valid = result_valid_q && !result_stage3_q;
  assign out_valid = result_valid_q && result_stage3_q;
  assign out_ctx   = result_ctx_q;
  assign out_first = result_first_q;
  assign out_short = result_short_q;
  assign out_i     = result_i_q;
  assign out_q     = result_q_q;

endmodule
