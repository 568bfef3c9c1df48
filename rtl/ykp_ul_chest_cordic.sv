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
    output logic signed [MaxLayers-1:0][AngleW-1:0] step,
    output logic busy
);

  localparam int unsigned XW = 26;
  localparam int unsigned AccW = 30;
  localparam int unsigned InW = 23;

  typedef enum logic [1:0] {
    CordicIdle,
    CordicLoad,
    CordicIterate,
    CordicStore
  } state_e;

  state_e state_q;
  logic [LayerW-1:0] layer_q;
  logic [4:0] iteration_q;
  logic signed [XW-1:0] x_q;
  logic signed [XW-1:0] y_q;
  logic signed [AccW-1:0] acc_q;
  logic zero_q;

  // smallest shift that brings both parts into 23 bits
  logic signed [CorrW-1:0] corr_i;
  logic signed [CorrW-1:0] corr_q;
  logic [5:0] norm_shift;

  assign corr_i = corr[layer_q][0];
  assign corr_q = corr[layer_q][1];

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

  logic [5:0] shift_i;
  logic [5:0] shift_q;
  logic signed [CorrW-1:0] norm_i;
  logic signed [CorrW-1:0] norm_q;

  assign shift_i = needed_shift(corr_i);
  assign shift_q = needed_shift(corr_q);
  assign norm_shift = (shift_i > shift_q) ? shift_i : shift_q;
  assign norm_i = corr_i >>> norm_shift;
  assign norm_q = corr_q >>> norm_shift;

  logic unused_norm;
  assign unused_norm = ^{norm_i[CorrW-1:XW], norm_q[CorrW-1:XW]};

  // two iterations per cycle
  function automatic logic signed [XW+XW+AccW-1:0] iterate(
      input logic signed [XW-1:0] x, input logic signed [XW-1:0] y,
      input logic signed [AccW-1:0] acc, input logic [4:0] index, input logic [2:0] factor);
    logic signed [  XW-1:0] x_next;
    logic signed [  XW-1:0] y_next;
    logic signed [AccW-1:0] angle;
    angle = AccW'(cordic_step(factor, index));
    if (!y[XW-1]) begin
      x_next = x + (y >>> index);
      y_next = y - (x >>> index);
      return {x_next, y_next, acc + angle};
    end
    x_next = x - (y >>> index);
    y_next = y + (x >>> index);
    return {x_next, y_next, acc - angle};
  endfunction

  logic signed [XW+XW+AccW-1:0] first_iteration;
  logic signed [XW+XW+AccW-1:0] second_iteration;

  assign first_iteration = iterate(x_q, y_q, acc_q, iteration_q, spacing);
  assign second_iteration = iterate(
      first_iteration[XW+XW+AccW-1-:XW],
      first_iteration[XW+AccW-1-:XW],
      first_iteration[AccW-1:0],
      iteration_q + 5'd1,
      spacing
  );

  logic signed [AccW-1:0] half;
  assign half = AccW'(half_turn(spacing));

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      state_q <= CordicIdle;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state_q)
        CordicIdle: if (start) state_q <= CordicLoad;
        CordicLoad: state_q <= CordicIterate;
        CordicIterate: if (iteration_q == 5'(CordicSteps - 2)) state_q <= CordicStore;
        CordicStore: begin
          if (layer_q == LayerW'(layers - 1'b1)) begin
            state_q <= CordicIdle;
            done <= 1'b1;
          end else begin
            state_q <= CordicLoad;
          end
        end
        default: state_q <= CordicIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state_q)
      CordicIdle: begin
        layer_q <= '0;
        if (start) step <= '0;
      end
      CordicLoad: begin
        iteration_q <= '0;
        zero_q <= (corr_i == '0) && (corr_q == '0);
        if (norm_i < 0) begin
          x_q   <= -XW'(norm_i);
          y_q   <= -XW'(norm_q);
          acc_q <= corr_q[CorrW-1] ? -half : half;
        end else begin
          x_q   <= XW'(norm_i);
          y_q   <= XW'(norm_q);
          acc_q <= '0;
        end
      end
      CordicIterate: begin
        iteration_q <= iteration_q + 5'd2;
        x_q <= second_iteration[XW+XW+AccW-1-:XW];
        y_q <= second_iteration[XW+AccW-1-:XW];
        acc_q <= second_iteration[AccW-1:0];
      end
      CordicStore: begin
        layer_q <= layer_q + 1'b1;
        step[layer_q] <= zero_q ? '0 : AngleW'((acc_q + AccW'(8)) >>> 4);
      end
      default: ;
    endcase
  end

  assign busy = state_q != CordicIdle;

endmodule
