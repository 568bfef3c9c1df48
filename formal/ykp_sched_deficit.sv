module ykp_sched_deficit
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] waiting,
    input logic [NumCells-1:0] short_item,
    input logic [NumCells-1:0][WeightW-1:0] weight
);

  localparam int unsigned CreditW = 7;
  localparam int unsigned CreditMax = 15 * CostLong + CostLong - 1;
  localparam int unsigned WaitMax = 120;
  localparam int unsigned WaitW = 8;
  localparam int unsigned JoinWaitMax = 1;
  localparam int unsigned JoinW = 2;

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
      .waiting   (waiting),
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

  // a cell's candidate either has a pdp buffer or waits for one
  always_comb begin
    assume ((eligible & waiting) == '0);
  end

  // round membership and the credit each cell could spend in a decision, rebuilt here
  logic [NumCells-1:0] member;
  logic [NumCells-1:0] in_round_q;
  logic [NumCells-1:0] joining;
  logic [NumCells-1:0][CreditW-1:0] quantum;
  logic [NumCells-1:0] can_pay;

  assign member  = eligible | waiting;
  assign joining = eligible & ~in_round_q;

  // quantum last set or added for each cell, how long an eligible cell has waited, and the
  // other cell's grants since a cell joined
  logic [NumCells-1:0][CreditW-1:0] last_quantum_q;
  logic [NumCells-1:0] cleared_q;
  logic [NumCells-1:0] kept_q;
  logic [NumCells-1:0][CreditW-1:0] kept_credit_q;
  logic [NumCells-1:0][WaitW-1:0] wait_q;
  logic [NumCells-1:0] join_open_q;
  logic [NumCells-1:0][JoinW-1:0] join_others_q;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [WeightW-1:0] weight_used;
    logic [CreditW-1:0] credit_now;
    logic [CreditW-1:0] cost;
    logic granted;
    logic other_granted;

    assign weight_used = (weight[c] == '0) ? WeightW'(1) : weight[c];
    assign quantum[c] = CreditW'(weight_used) * CreditW'(CostLong);
    assign credit_now = (joining != '0 && member[c]) ? quantum[c] : credit[c];
    assign cost = short_item[c] ? CreditW'(CostShort) : CreditW'(CostLong);
    assign can_pay[c] = credit_now >= cost;
    assign granted = grant && grant_cell == cell_t'(c);
    assign other_granted = grant && grant_cell != cell_t'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_round_q[c] <= 1'b0;
        last_quantum_q[c] <= '0;
        cleared_q[c] <= 1'b0;
        kept_q[c] <= 1'b0;
        kept_credit_q[c] <= '0;
        wait_q[c] <= '0;
        join_open_q[c] <= 1'b0;
        join_others_q[c] <= '0;
      end else begin
        cleared_q[c] <= decide && !member[c];
        kept_q[c] <= decide && waiting[c] && joining == '0 && !(replenish && !can_pay[c]);
        kept_credit_q[c] <= credit[c];
        if (decide) begin
          in_round_q[c] <= eligible[c] || waiting[c] && in_round_q[c];
          if (member[c] && (joining != '0 || replenish && !can_pay[c])) begin
            last_quantum_q[c] <= quantum[c];
          end
          if (!eligible[c] || granted) wait_q[c] <= '0;
          else wait_q[c] <= wait_q[c] + WaitW'(1);
          if (!eligible[c] || granted) begin
            join_open_q[c]   <= 1'b0;
            join_others_q[c] <= '0;
          end else if (joining[c]) begin
            join_open_q[c]   <= 1'b1;
            join_others_q[c] <= other_granted ? JoinW'(1) : '0;
          end else if (join_open_q[c] && other_granted && join_others_q[c] != '1) begin
            join_others_q[c] <= join_others_q[c] + JoinW'(1);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        ap_credit_quantum : assert (credit[c] <= last_quantum_q[c] + CreditW'(CostLong - 1));
        ap_credit_max : assert (credit[c] <= CreditW'(CreditMax));
        ap_cleared : assert (!cleared_q[c] || credit[c] == '0);
        ap_kept : assert (!kept_q[c] || credit[c] == kept_credit_q[c]);
        ap_wait : assert (wait_q[c] <= WaitW'(WaitMax));
        ap_join_wait : assert (join_others_q[c] <= JoinW'(JoinWaitMax));
        ap_grant_eligible : assert (!granted || eligible[c] && can_pay[c]);
      end
    end
  end

endmodule
