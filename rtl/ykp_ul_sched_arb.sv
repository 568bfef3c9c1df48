module ykp_ul_sched_arb
  import ykp_ul_pkg::*;
#(
    parameter int unsigned CostW = RbW,
    parameter int unsigned QuantumUnit = MaxRb,
    parameter int unsigned CreditW = 11
) (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] hold,
    input logic [NumCells-1:0][CostW-1:0] cost,
    input logic [NumCells-1:0][CellWeightW-1:0] weight,
    output logic grant,
    output logic stall,
    output cell_t grant_cell,
    output logic replenish,
    output logic [NumCells-1:0][CreditW-1:0] credit
);

  logic [NumCells-1:0][CreditW-1:0] quantum;
  logic [NumCells-1:0][CreditW-1:0] credit_d;
  logic [NumCells-1:0] member_q;
  logic [NumCells-1:0] restart;
  logic [NumCells-1:0] can_pay;
  logic [NumCells-1:0] candidate;
  logic [NumCells-1:0] kept;
  logic new_round;
  logic decision;
  cell_t last_q;

  // sums and compares for both starting credits
  logic [NumCells-1:0] quantum_pays;
  logic [NumCells-1:0] credit_pays;
  logic [NumCells-1:0][CreditW-1:0] quantum_paid;
  logic [NumCells-1:0][CreditW-1:0] credit_paid;
  logic [NumCells-1:0][CreditW-1:0] quantum_added;
  logic [NumCells-1:0][CreditW-1:0] credit_added;

  // a cell that joins starts a new round with every eligible cell at its quantum
  assign new_round = (eligible & ~member_q) != '0;

  // credit per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [CellWeightW-1:0] weight_used;
    assign weight_used = (weight[c] == '0) ? CellWeightW'(1) : weight[c];
    assign quantum[c] = CreditW'(weight_used) * CreditW'(QuantumUnit);

    assign quantum_pays[c] = quantum[c] >= CreditW'(cost[c]);
    assign credit_pays[c] = credit[c] >= CreditW'(cost[c]);
    assign quantum_paid[c] = quantum[c] - CreditW'(cost[c]);
    assign credit_paid[c] = credit[c] - CreditW'(cost[c]);
    assign quantum_added[c] = quantum[c] + quantum[c];
    assign credit_added[c] = credit[c] + quantum[c];

    assign restart[c] = new_round && eligible[c];
    assign can_pay[c] = restart[c] ? quantum_pays[c] : credit_pays[c];
  end

  // a member that is between two of its items keeps its place and credit. No round is added while
  // it is away, so a decision that would only add quanta waits for it.
  assign kept = hold & member_q & ~eligible;
  assign candidate = eligible & can_pay;
  assign grant = decide && candidate != '0;
  assign stall = decide && candidate == '0 && kept != '0;
  assign decision = decide && !stall;
  assign replenish = decision && eligible != '0 && candidate == '0;

  // interleave the cells that can pay
  always_comb begin
    if (candidate == '1) grant_cell = ~last_q;
    else grant_cell = candidate[1] ? cell_t'(1) : cell_t'(0);
  end

  always_comb begin
    credit_d = credit;
    if (decision) begin
      for (int c = 0; c < NumCells; c++) begin
        if (kept[c]) credit_d[c] = credit[c];
        else if (!eligible[c]) credit_d[c] = '0;
        else if (grant && grant_cell == cell_t'(c))
          credit_d[c] = restart[c] ? quantum_paid[c] : credit_paid[c];
        else if (replenish) credit_d[c] = restart[c] ? quantum_added[c] : credit_added[c];
        else credit_d[c] = restart[c] ? quantum[c] : credit[c];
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
      if (decision) member_q <= eligible | kept;
      if (grant) last_q <= grant_cell;
    end
  end

endmodule
