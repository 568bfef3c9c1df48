module ykp_sched_deficit
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] short_item,
    input logic [NumCells-1:0][WeightW-1:0] weight
);

  localparam int unsigned CreditW = 7;
  localparam int unsigned CreditMax = 15 * CostLong + CostLong - 1;
  localparam int unsigned WaitMax = CreditMax + 2;
  localparam int unsigned WaitW = 8;

  logic grant;
  cell_t grant_cell;
  logic replenish;
  logic [NumCells-1:0][CreditW-1:0] credit;

  ykp_sched_arb #(
      .CreditW(CreditW)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .decide    (decide),
      .eligible  (eligible),
      .short_item(short_item),
      .weight    (weight),
      .grant     (grant),
      .grant_cell(grant_cell),
      .replenish (replenish),
      .credit    (credit)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // quantum last set or added for each cell, and how long an eligible cell has waited
  logic [NumCells-1:0] member_q;
  logic [NumCells-1:0][CreditW-1:0] last_quantum_q;
  logic [NumCells-1:0] cleared_q;
  logic [NumCells-1:0][WaitW-1:0] wait_q;
  logic [NumCells-1:0][CreditW-1:0] quantum;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [WeightW-1:0] weight_used;
    assign weight_used = (weight[c] == '0) ? WeightW'(1) : weight[c];
    assign quantum[c]  = CreditW'(weight_used) * CreditW'(CostLong);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        member_q[c] <= 1'b0;
        last_quantum_q[c] <= '0;
        cleared_q[c] <= 1'b0;
        wait_q[c] <= '0;
      end else begin
        cleared_q[c] <= decide && !eligible[c];
        if (decide) begin
          member_q[c] <= eligible[c];
          if (eligible[c] && ((eligible & ~member_q) != '0 || replenish)) begin
            last_quantum_q[c] <= quantum[c];
          end
          if (!eligible[c] || (grant && grant_cell == cell_t'(c))) wait_q[c] <= '0;
          else wait_q[c] <= wait_q[c] + WaitW'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        ap_credit_quantum : assert (credit[c] <= last_quantum_q[c] + CreditW'(CostLong - 1));
        ap_credit_max : assert (credit[c] <= CreditW'(CreditMax));
        ap_cleared : assert (!cleared_q[c] || credit[c] == '0);
        ap_wait : assert (wait_q[c] <= WaitW'(WaitMax));
        ap_grant_eligible : assert (!(grant && grant_cell == cell_t'(c)) || eligible[c]);
      end
    end
  end

endmodule
