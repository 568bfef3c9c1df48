module ykp_sched_arb
  import ykp_pkg::*;
#(
    parameter int unsigned CreditW = 7
) (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] short_item,
    input logic [NumCells-1:0][WeightW-1:0] weight,
    output logic grant,
    output cell_t grant_cell,
    output logic replenish,
    output logic [NumCells-1:0][CreditW-1:0] credit
);

  localparam int unsigned CostW = 3;

  logic [NumCells-1:0][CostW-1:0] cost;
  logic [NumCells-1:0][CreditW-1:0] quantum;
  logic [NumCells-1:0] has_credit;
  logic [NumCells-1:0] candidate;
  logic [NumCells-1:0] member_q;
  logic [NumCells-1:0] joining;
  logic [NumCells-1:0][CreditW-1:0] credit_now;
  logic [NumCells-1:0][CreditW-1:0] credit_d;
  cell_t last_q;

  // cost and replenish amount per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assign cost[c] = short_item[c] ? CostW'(CostShort) : CostW'(CostLong);
    logic [WeightW-1:0] weight_used;
    assign weight_used = (weight[c] == '0) ? WeightW'(1) : weight[c];
    assign quantum[c] = CreditW'(weight_used) * CreditW'(CostLong);
    // a join starts a new round with every eligible cell at its quantum, so equal weights alternate
    assign joining[c] = eligible[c] && !member_q[c];
    assign credit_now[c] = (joining != '0 && eligible[c]) ? quantum[c] : credit[c];
    assign has_credit[c] = credit_now[c] >= CreditW'(cost[c]);
  end

  assign candidate = eligible & has_credit;
  assign grant = decide && (candidate != '0);
  assign replenish = decide && (eligible != '0) && (candidate == '0);

  // alternate between the cells that can pay
  always_comb begin
    if (candidate == '1) grant_cell = ~last_q;
    else grant_cell = candidate[1] ? cell_t'(1) : cell_t'(0);
  end

  always_comb begin
    credit_d = credit;
    for (int c = 0; c < NumCells; c++) begin
      if (decide) begin
        if (!eligible[c]) credit_d[c] = '0;
        else if (grant && grant_cell == cell_t'(c)) credit_d[c] = credit_now[c] - CreditW'(cost[c]);
        else if (replenish) credit_d[c] = credit_now[c] + quantum[c];
        else credit_d[c] = credit_now[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit   <= '0;
      member_q <= '0;
      last_q   <= cell_t'(1);
    end else begin
      credit <= credit_d;
      if (decide) member_q <= eligible;
      if (grant) last_q <= grant_cell;
    end
  end

endmodule
