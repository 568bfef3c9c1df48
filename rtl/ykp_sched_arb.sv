module ykp_sched_arb
  import ykp_pkg::*;
#(
    parameter int unsigned CreditW = 7
) (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] waiting,
    input logic [NumCells-1:0] short_item,
    input logic [NumCells-1:0][WeightW-1:0] weight,
    output logic grant,
    output cell_t grant_cell,
    output logic replenish,
    output logic [NumCells-1:0][CreditW-1:0] credit
);

  localparam int unsigned CostW = 3;

  logic [NumCells-1:0][CostW-1:0] cost;
  logic [NumCells-1:0][WeightW-1:0] weight_used;
  logic [NumCells-1:0][CreditW-1:0] quantum;
  logic [NumCells-1:0] member;
  logic [NumCells-1:0] in_round_q;
  logic [NumCells-1:0] joining;
  logic [NumCells-1:0] pending_q;
  logic [NumCells-1:0] pending_d;
  logic restart;
  logic [NumCells-1:0][CreditW-1:0] credit_now;
  logic [NumCells-1:0][CreditW-1:0] credit_d;
  logic [NumCells-1:0] has_credit;
  logic [NumCells-1:0] candidate;
  cell_t last_q;

  // cost and replenish amount per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assign cost[c] = short_item[c] ? CostW'(CostShort) : CostW'(CostLong);
    assign weight_used[c] = (weight[c] == '0) ? WeightW'(1) : weight[c];
    assign quantum[c] = CreditW'(weight_used[c]) * CreditW'(CostLong);
  end

  // A cell waiting only for its own pdp buffer keeps its credit, and once it has been eligible it
  // also keeps its place in the round, so its return is no join. A join restarts the round.
  assign member  = eligible | waiting;
  assign joining = eligible & ~in_round_q;
  assign restart = joining != '0;

  for (genvar c = 0; c < NumCells; c++) begin : g_pay
    assign credit_now[c] = (restart && member[c]) ? quantum[c] : credit[c];
    assign has_credit[c] = credit_now[c] >= CreditW'(cost[c]);
  end

  assign candidate = eligible & has_credit;
  assign grant = decide && (candidate != '0);
  assign replenish = decide && (eligible != '0) && (candidate == '0);

  // Between two payers a cell that joined and is still ungranted goes first, then a joining cell,
  // then the larger credit, then the cell not granted last. On a restart every credit is its
  // quantum, so the weights are compared there. Both compares read registers only.
  logic credit_more;
  logic credit_same;
  logic pick_one;

  always_comb begin
    if (restart) begin
      credit_more = weight_used[1] > weight_used[0];
      credit_same = weight_used[1] == weight_used[0];
    end else begin
      credit_more = credit[1] > credit[0];
      credit_same = credit[1] == credit[0];
    end
  end

  always_comb begin
    if (pending_q[1] != pending_q[0]) pick_one = pending_q[1];
    else if (joining[1] != joining[0]) pick_one = joining[1];
    else if (credit_same) pick_one = last_q == cell_t'(0);
    else pick_one = credit_more;
  end

  always_comb begin
    if (candidate == '1) grant_cell = pick_one ? cell_t'(1) : cell_t'(0);
    else grant_cell = candidate[1] ? cell_t'(1) : cell_t'(0);
  end

  // joined and not yet granted
  for (genvar c = 0; c < NumCells; c++) begin : g_pending
    assign pending_d[c] = eligible[c] && (joining[c] || pending_q[c])
        && !(grant && grant_cell == cell_t'(c));
  end

  always_comb begin
    credit_d = credit;
    for (int c = 0; c < NumCells; c++) begin
      if (decide) begin
        if (!member[c]) credit_d[c] = '0;
        else if (grant && grant_cell == cell_t'(c)) credit_d[c] = credit_now[c] - CreditW'(cost[c]);
        else if (replenish && !has_credit[c]) credit_d[c] = credit_now[c] + quantum[c];
        else credit_d[c] = credit_now[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit     <= '0;
      in_round_q <= '0;
      pending_q  <= '0;
      last_q     <= cell_t'(1);
    end else begin
      credit <= credit_d;
      if (decide) begin
        in_round_q <= eligible | (waiting & in_round_q);
        pending_q  <= pending_d;
      end
      if (grant) last_q <= grant_cell;
    end
  end

endmodule
