module ykp_ul_sched_deficit
  import ykp_ul_pkg::*;
#(
    // four resource blocks stand for the hundred of the design
    parameter int unsigned CostW = 3,
    parameter int unsigned Unit  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] hold,
    input logic [NumCells-1:0][CostW-1:0] cost,
    input logic [NumCells-1:0][CellWeightW-1:0] weight
);

  localparam int unsigned CreditW = 7;
  localparam int unsigned CreditMax = 15 * Unit + Unit - 1;
  localparam int unsigned WaitMax = CreditMax + 2;
  localparam int unsigned WaitW = 8;

  logic grant;
  logic stall;
  logic decision;
  cell_t grant_cell;
  logic replenish;
  logic [NumCells-1:0][CreditW-1:0] credit;

  ykp_ul_sched_arb #(
      .CostW      (CostW),
      .QuantumUnit(Unit),
      .CreditW    (CreditW)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .decide    (decide),
      .eligible  (eligible),
      .hold      (hold),
      .cost      (cost),
      .weight    (weight),
      .grant     (grant),
      .stall     (stall),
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

  logic checking;
  assign checking = started_q && rst_n;

  assign decision = decide && !stall;

  logic [NumCells-1:0] member_q;
  logic [NumCells-1:0] kept_q;
  logic [NumCells-1:0][CreditW-1:0] kept_credit_q;
  logic [NumCells-1:0][CreditW-1:0] last_quantum_q;
  logic [NumCells-1:0] cleared_q;
  logic [NumCells-1:0][WaitW-1:0] wait_q;
  logic [NumCells-1:0] joined_q;
  logic [NumCells-1:0][1:0] other_grants_q;
  logic [NumCells-1:0][CreditW-1:0] quantum;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [CellWeightW-1:0] weight_used;
    assign weight_used = (weight[c] == '0) ? CellWeightW'(1) : weight[c];
    assign quantum[c]  = CreditW'(weight_used) * CreditW'(Unit);

    // an item costs 1 to Unit resource blocks
    always_comb begin
      assume (cost[c] != '0 && cost[c] <= CostW'(Unit));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        member_q[c] <= 1'b0;
        last_quantum_q[c] <= '0;
        cleared_q[c] <= 1'b0;
        kept_q[c] <= 1'b0;
        kept_credit_q[c] <= '0;
        wait_q[c] <= '0;
        joined_q[c] <= 1'b0;
        other_grants_q[c] <= '0;
      end else begin
        cleared_q[c] <= decision && !eligible[c] && !(hold[c] && member_q[c]);
        kept_q[c] <= decision && !eligible[c] && hold[c] && member_q[c];
        kept_credit_q[c] <= credit[c];
        if (decision) begin
          member_q[c] <= eligible[c] || (hold[c] && member_q[c]);
          if (eligible[c] && ((eligible & ~member_q) != '0 || replenish)) begin
            last_quantum_q[c] <= quantum[c];
          end
          if (!eligible[c] || (grant && grant_cell == cell_t'(c))) begin
            wait_q[c] <= '0;
            joined_q[c] <= 1'b0;
            other_grants_q[c] <= '0;
          end else begin
            wait_q[c] <= wait_q[c] + WaitW'(1);
            if (!member_q[c]) joined_q[c] <= 1'b1;
            if (grant && other_grants_q[c] != '1) other_grants_q[c] <= other_grants_q[c] + 2'd1;
          end
        end
      end
    end

    ap_credit_quantum :
    assert property (@(posedge clk) !checking || credit[c] <= last_quantum_q[c] + CreditW'(Unit - 1));
    ap_credit_max :
    assert property (@(posedge clk) !checking || credit[c] <= CreditW'(CreditMax));
    ap_cleared :
    assert property (@(posedge clk) !checking || !cleared_q[c] || credit[c] == '0);
    ap_kept :
    assert property (@(posedge clk) !checking || !kept_q[c] || credit[c] == kept_credit_q[c]);
    ap_stall_kept :
    assert property (@(posedge clk) !checking || !stall || (hold & member_q & ~eligible) != '0);
    ap_wait :
    assert property (@(posedge clk) !checking || wait_q[c] <= WaitW'(WaitMax));
    ap_join_wait :
    assert property (@(posedge clk) !checking || !joined_q[c] || other_grants_q[c] <= 2'd1);
    ap_grant_eligible :
    assert property (@(posedge clk) !checking || !(grant && grant_cell == cell_t'(c)) || eligible[c]);
  end

endmodule
