module ykp_ul_chest_cordic
  import ykp_ul_pkg::*;
  import ykp_ul_chest_tables_pkg::*;
#(
    parameter int unsigned CorrW = 48
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic start,
    input logic [2:0] spacing,
    input logic [LayerCountW-1:0] layers,
    input logic signed [MaxLayers-1:0][1:0][CorrW-1:0] corr,
    output logic done,
    output logic soon,
    output logic signed [MaxLayers-1:0][AngleW-1:0] step,
    output logic busy
);

  localparam int unsigned XW = 26;
  localparam int unsigned AccW = 30;
  localparam int unsigned InW = 23;

  typedef enum logic [2:0] {
    CordicIdle,
    CordicMeasure,
    CordicLoad,
    CordicIterate,
    CordicStore
  } state_e;

  state_e state_q;
  logic [4:0] iteration_q;
  logic signed [AccW-1:0] angle_q;
  logic signed [MaxLayers-1:0][XW-1:0] x_q;
  logic signed [MaxLayers-1:0][XW-1:0] y_q;
  logic signed [MaxLayers-1:0][AccW-1:0] acc_q;
  logic [MaxLayers-1:0] zero_q;

  // smallest shift that brings both parts of every layer into 23 bits, found in the cycle of start,
  // so the shift and the half-plane negation get a cycle each. The sums stay put while the CORDIC
  // runs.
  logic [MaxLayers-1:0][5:0] norm_shift_q;
  logic signed [MaxLayers-1:0][CorrW-1:0] norm_i;
  logic signed [MaxLayers-1:0][CorrW-1:0] norm_q;
  logic signed [AccW-1:0] half;

  function automatic logic [5:0] needed_shift(input logic signed [CorrW-1:0] value);
    logic [5:0] result;
    logic signed [CorrW-1:0] top;
    result = 6'(CorrW - InW + 1);
    for (int n = CorrW - InW + 1; n >= 0; n--) begin
      top = value >>> (InW - 1 + n);
      if (top == '0 || top == '1) result = 6'(n);
    end
    return result;
  endfunction

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      norm_i[l] = $signed(corr[l][0]) >>> norm_shift_q[l];
      norm_q[l] = $signed(corr[l][1]) >>> norm_shift_q[l];
    end
  end

  assign half = AccW'(half_turn(spacing));

  logic unused_norm;
  assign unused_norm = ^{norm_i, norm_q};

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      state_q <= CordicIdle;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        CordicIdle: if (start) state_q <= CordicMeasure;
        CordicMeasure: state_q <= CordicLoad;
        CordicLoad: state_q <= CordicIterate;
        CordicIterate: if (iteration_q == 5'(CordicSteps - 1)) state_q <= CordicStore;
        CordicStore: begin
          state_q <= CordicIdle;
          done <= 1'b1;
        end
        default: state_q <= CordicIdle;
      endcase
    end
  end

  // value plus or minus the shifted operand, with the upper half formed for both carries
  localparam int unsigned LowW = XW / 2;
  localparam int unsigned UpW = XW - LowW;

  function automatic logic signed [XW-1:0] step_add(
      input logic signed [XW-1:0] value, input logic signed [XW-1:0] operand, input logic subtract);
    logic [ XW-1:0] addend;
    logic [ LowW:0] low;
    logic [UpW-1:0] up_plain;
    logic [UpW-1:0] up_carry;
    addend = subtract ? ~operand : operand;
    low = {1'b0, value[LowW-1:0]} + {1'b0, addend[LowW-1:0]} + (LowW + 1)'(subtract);
    up_plain = value[XW-1:LowW] + addend[XW-1:LowW];
    up_carry = value[XW-1:LowW] + addend[XW-1:LowW] + UpW'(1);
    return {low[LowW] ? up_carry : up_plain, low[LowW-1:0]};
  endfunction

  // load every layer, then iterate all layers together
  always_ff @(posedge clk) begin
    unique case (state_q)
      CordicIdle: begin
        iteration_q <= '0;
        angle_q <= AccW'(cordic_step(spacing, 5'd0));
        if (start) begin
          x_q <= '0;
          y_q <= '0;
          acc_q <= '0;
          zero_q <= '1;
          for (int l = 0; l < MaxLayers; l++) begin
            logic [5:0] shift_i;
            logic [5:0] shift_q;
            shift_i = needed_shift(corr[l][0]);
            shift_q = needed_shift(corr[l][1]);
            norm_shift_q[l] <= (shift_i > shift_q) ? shift_i : shift_q;
          end
        end
      end
      CordicMeasure: begin
        for (int l = 0; l < MaxLayers; l++) begin
          x_q[l] <= XW'(norm_i[l]);
          y_q[l] <= XW'(norm_q[l]);
        end
      end
      CordicLoad: begin
        for (int l = 0; l < MaxLayers; l++) begin
          zero_q[l] <= (corr[l][0] == '0) && (corr[l][1] == '0);
          if (corr[l][0][CorrW-1]) begin
            x_q[l]   <= -x_q[l];
            y_q[l]   <= -y_q[l];
            acc_q[l] <= corr[l][1][CorrW-1] ? -half : half;
          end else begin
            acc_q[l] <= '0;
          end
        end
      end
      CordicIterate: begin
        iteration_q <= iteration_q + 5'd1;
        angle_q <= AccW'(cordic_step(spacing, iteration_q + 5'd1));
        for (int l = 0; l < MaxLayers; l++) begin
          x_q[l]   <= step_add(x_q[l], $signed(y_q[l]) >>> iteration_q, y_q[l][XW-1]);
          y_q[l]   <= step_add(y_q[l], $signed(x_q[l]) >>> iteration_q, !y_q[l][XW-1]);
          acc_q[l] <= y_q[l][XW-1] ? acc_q[l] - angle_q : acc_q[l] + angle_q;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == CordicIdle && start) begin
      step <= '0;
    end else if (state_q == CordicStore) begin
      for (int l = 0; l < MaxLayers; l++) begin
        step[l] <= (zero_q[l] || LayerCountW'(l) >= layers) ? '0 :
            AngleW'(((acc_q[l]) + AccW'(8)) >>> 4);
      end
    end
  end

  // the last four iterations, the store and the cycle of done follow at a fixed pace
  localparam int unsigned SoonLead = 4;

  assign soon = ((state_q == CordicIterate) && (iteration_q >= 5'(CordicSteps - 1 - SoonLead))) ||
      (state_q == CordicStore);
  assign busy = state_q != CordicIdle;

endmodule
