module ykp_ul_sched_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned CreditW = 11
) (
    input logic clk,
    input logic rst_n,

    input logic  item_valid,
    input logic  item_fire,
    input item_t item,
    input logic  note_valid,
    input logic  note_ready,
    input note_t note,
    input logic  release_valid,
    input cell_t release_cell,
    input logic  alloc_req_valid,
    input logic  alloc_rsp_valid,

    input logic [NumCells-1:0] abort,
    input logic [NumCells-1:0] busy,
    input logic [NumCells-1:0][AllocCountW-1:0] head_count,
    input logic out_valid,
    input cell_t out_cell,

    input logic decide,
    input logic stall,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] hold,
    input logic [NumCells-1:0] member,
    input logic grant,
    input cell_t grant_cell,
    input logic replenish,
    input logic [NumCells-1:0][CellWeightW-1:0] weight,
    input logic [NumCells-1:0][CreditW-1:0] credit
);

  localparam int unsigned CreditMax = 15 * MaxRb + MaxRb - 1;
  localparam int unsigned KeyW = AllocW + 1;

  logic note_take;
  logic [NumCells-1:0] any_q;
  logic [NumCells-1:0][KeyW-1:0] last_key_q;
  logic [NumCells-1:0] joined_q;
  logic [NumCells-1:0][CreditW-1:0] last_quantum_q;
  logic [NumCells-1:0] cleared_q;
  logic [NumCells-1:0] kept_q;
  logic [NumCells-1:0][CreditW-1:0] kept_credit_q;
  logic [NumCells-1:0][1:0] other_grants_q;

  assign note_take = note_valid && note_ready;

  ap_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid && !item_fire |=> $stable(
      item
  ) && (item_valid || abort[item.cell_id]));

  ap_item_abort :
  assert property (@(posedge clk) disable iff (!rst_n) item_valid |-> !abort[item.cell_id]);

  // a note never overtakes an item of its cell waiting for the pipeline
  ap_note_after_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_valid |-> !(out_valid && out_cell == note.cell_id));

  // slots come back only after the descriptor's last note
  logic [NumCells-1:0] last_note_q;

  for (genvar c = 0; c < NumCells; c++) begin : g_last
    always_ff @(posedge clk) begin
      if (!rst_n) last_note_q[c] <= 1'b0;
      else last_note_q[c] <= note_take && note.cell_id == cell_t'(c) && note.kind != NoteSkip;
    end
  end

  ap_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> last_note_q[release_cell]);

  // summary counts add up to the descriptor's items
  ap_summary_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      note_take && note.kind == NoteSummary |-> ItemCountW'(note.completed + note.expired
      + note.invalid + note.aborted) == ItemCountW'({
      head_count[note.cell_id], 1'b0
  }));

  // lookup latency
  ap_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> ##2 alloc_rsp_valid);

  // arbiter
  ap_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> decide && eligible[grant_cell]);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic item_here;
    logic skip_here;
    logic entry_here;
    logic [KeyW-1:0] key;

    assign item_here = item_fire && item.cell_id == cell_t'(c);
    assign skip_here = note_take && note.cell_id == cell_t'(c) && note.kind == NoteSkip;
    assign entry_here = item_here || skip_here;
    assign key = item_here ? {item.alloc, item.slot} : {note.alloc, note.slot};

    // entries of a descriptor in allocation and slot order
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        any_q[c] <= 1'b0;
        last_key_q[c] <= '0;
      end else begin
        if (entry_here) begin
          any_q[c] <= 1'b1;
          last_key_q[c] <= key;
        end else if (note_take && note.cell_id == cell_t'(c)) begin
          any_q[c] <= 1'b0;
        end
      end
    end

    ap_entry_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_here && any_q[c] |-> key == last_key_q[c] + 1'b1);

    ap_entry_first :
    assert property (@(posedge clk) disable iff (!rst_n) entry_here && !any_q[c] |-> key == '0);

    ap_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n) !(item_here && skip_here));

    ap_abort_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) abort[c] |-> !item_here && !skip_here);

    ap_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !busy[c] |-> !(note_valid && note.cell_id == cell_t'(c)) && !(out_valid && out_cell == cell_t'(c)));

    // deficit bound
    logic [CreditW-1:0] quantum;
    assign quantum = CreditW'((weight[c] == '0) ? CellWeightW'(1) : weight[c]) * CreditW'(MaxRb);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_quantum_q[c] <= '0;
        cleared_q[c] <= 1'b0;
        kept_q[c] <= 1'b0;
        kept_credit_q[c] <= '0;
      end else begin
        cleared_q[c] <= decide && !stall && !eligible[c] && !(hold[c] && member[c]);
        kept_q[c] <= decide && !stall && !eligible[c] && hold[c] && member[c];
        kept_credit_q[c] <= credit[c];
        if (decide && !stall && eligible[c] && ((eligible & ~member) != '0 || replenish)) begin
          last_quantum_q[c] <= quantum;
        end
      end
    end

    ap_credit_quantum :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[c] <= last_quantum_q[c] + CreditW'(MaxRb - 1));

    ap_credit_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) cleared_q[c] |-> credit[c] == '0);

    // a member between two of its items keeps its credit
    ap_credit_kept :
    assert property (@(posedge clk) disable iff (!rst_n) kept_q[c] |-> credit[c] == kept_credit_q[c]);

    ap_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) credit[c] <= CreditW'(CreditMax));

    // a cell that joins waits for at most one item of the other cell
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        joined_q[c] <= 1'b0;
        other_grants_q[c] <= '0;
      end else if (decide && !stall) begin
        if (!eligible[c] || (grant && grant_cell == cell_t'(c))) begin
          joined_q[c] <= 1'b0;
          other_grants_q[c] <= '0;
        end else begin
          if (!member[c]) joined_q[c] <= 1'b1;
          if (grant && other_grants_q[c] != '1) other_grants_q[c] <= other_grants_q[c] + 1'b1;
        end
      end
    end

    ap_join_wait :
    assert property (@(posedge clk) disable iff (!rst_n) joined_q[c] |-> other_grants_q[c] <= 2'd1);
  end

  logic unused_note;
  assign unused_note = ^{note.tag, note.status, note.desc_index};

endmodule

bind ykp_ul_sched ykp_ul_sched_chk #(
    .CreditW(CreditW)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .item_valid     (item.valid),
    .item_fire      (item.fire),
    .item           (item.item),
    .note_valid     (note.valid),
    .note_ready     (note.ready),
    .note           (note.note),
    .release_valid  (desc.release_valid),
    .release_cell   (desc.release_cell),
    .alloc_req_valid(alloc.req_valid),
    .alloc_rsp_valid(alloc.rsp_valid),
    .abort          (ctl.abort),
    .busy           (ctl.sched_busy),
    .head_count     ({g_cell[1].u_cell.head.alloc_count, g_cell[0].u_cell.head.alloc_count}),
    .out_valid      (out_valid_q),
    .out_cell       (out_cell),
    .decide         (decide),
    .stall          (stall),
    .eligible       (eligible),
    .hold           (hold),
    .member         (u_arb.member_q),
    .grant          (grant),
    .grant_cell     (grant_cell),
    .replenish      (replenish),
    .weight         (weight_q),
    .credit         (credit)
);
