module ykp_ul_sched_cell
  import ykp_ul_pkg::*;
#(
    parameter int unsigned CellIndex = 0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic abort_held,
    input logic [BudgetW-1:0] budget,

    // descriptors from the host
    input  logic                    push,
    input  logic  [  DescSlotW-1:0] push_slot,
    input  logic  [   RingIdxW-1:0] push_index,
    input  logic                    push_error,
    input  tag_t                    push_tag,
    input  addr_t                   push_grid_addr,
    input  logic  [    StrideW-1:0] push_stride,
    input  logic                    push_ext_cp,
    input  logic  [AllocCountW-1:0] push_alloc_count,
    output logic                    full,

    // allocation lookup
    output logic                   lookup_want,
    output logic   [DescSlotW-1:0] lookup_desc_slot,
    output logic   [   AllocW-1:0] lookup_alloc,
    input  logic                   lookup_grant,
    input  logic                   lookup_rsp,
    input  alloc_t                 lookup_alloc_rsp,

    // arbiter and item register
    output logic            eligible,
    output logic  [RbW-1:0] cost,
    output item_t           cand,
    input  logic            grant,
    input  logic            out_holds,
    input  logic            fired,

    // records outside the pipeline
    output logic  note_valid,
    output note_t note,
    input  logic  note_accept,

    output logic                 refilling,
    output logic                 hold,
    output logic                 release_valid,
    output logic [DescSlotW-1:0] release_slot,
    output logic                 busy
);

  typedef enum logic [2:0] {
    CellIdle    = 3'd0,
    CellStart   = 3'd1,
    CellReq     = 3'd2,
    CellWait    = 3'd3,
    CellCand    = 3'd4,
    CellSummary = 3'd5,
    CellDescErr = 3'd6
  } cell_e;

  typedef struct packed {
    logic active;
    logic error;
    logic [DescSlotW-1:0] slot;
    logic [RingIdxW-1:0] index;
    tag_t tag;
    addr_t grid_addr;
    logic [StrideW-1:0] stride;
    logic ext_cp;
    logic [AllocCountW-1:0] alloc_count;
  } held_t;

  cell_e state_q;
  held_t [NumDescSlots-1:0] held_q;
  logic [1:0] count_q;
  logic [AllocW-1:0] alloc_q;
  logic slot_q;
  logic cand_invalid_q;
  item_t cand_q;
  logic [ItemCountW-1:0] processed_q;
  logic [ItemCountW-1:0] expired_count_q;
  logic [ItemCountW-1:0] invalid_count_q;
  logic [ItemCountW-1:0] aborted_count;
  logic ran_out_q;
  logic aborted_q;
  logic [BudgetW-1:0] budget_left_q;
  logic expired_q;

  held_t head;
  held_t pushed;
  logic head_valid;
  logic head_done;
  logic activate_head;
  logic activate_next;
  logic expired;
  logic skip_note;
  logic last_item;
  logic advance;
  logic pop;

  assign head = held_q[0];
  assign head_valid = count_q != '0;
  assign full = count_q == 2'd2;
  assign head_done = state_q == CellSummary || state_q == CellDescErr;

  always_comb begin
    pushed = '0;
    pushed.error = push_error;
    pushed.slot = push_slot;
    pushed.index = push_index;
    pushed.tag = push_tag;
    pushed.grid_addr = push_grid_addr;
    pushed.stride = push_stride;
    pushed.ext_cp = push_ext_cp;
    pushed.alloc_count = push_alloc_count;
  end

  // budget, one counter owned by the descriptor issuing items
  assign activate_head = state_q == CellStart && !head.active;
  assign activate_next = count_q == 2'd2 && head_done && !held_q[1].active;
  assign expired = expired_q;

  // the zero test is registered to keep it off the note path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      budget_left_q <= '0;
      expired_q <= 1'b1;
    end else if ((activate_head && !head.error) || (activate_next && !held_q[1].error)) begin
      budget_left_q <= budget;
      expired_q <= budget == '0;
    end else if (budget_left_q != '0) begin
      budget_left_q <= budget_left_q - 1'b1;
      expired_q <= budget_left_q == BudgetW'(1);
    end
  end

  // entries of the current descriptor
  assign skip_note = state_q == CellCand && !abort && (cand_invalid_q || expired);
  assign eligible = state_q == CellCand && !abort_held && !cand_invalid_q && !expired;
  assign last_item = slot_q && alloc_q == AllocW'(head.alloc_count - 1'b1);
  assign advance = grant || (skip_note && note_accept);
  assign pop = head_done && note_accept;
  assign aborted_count = ItemCountW'({head.alloc_count, 1'b0}) - processed_q - expired_count_q
      - invalid_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CellIdle;
      held_q <= '0;
      count_q <= '0;
      alloc_q <= '0;
      slot_q <= 1'b0;
      cand_invalid_q <= 1'b0;
      cand_q <= '0;
      processed_q <= '0;
      expired_count_q <= '0;
      invalid_count_q <= '0;
      ran_out_q <= 1'b0;
      aborted_q <= 1'b0;
    end else begin
      // descriptor queue
      if (pop) begin
        held_q[0] <= held_q[1];
        held_q[1] <= '0;
        if (push) held_q[count_q-1] <= pushed;
        if (!push) count_q <= count_q - 1'b1;
      end else if (push) begin
        held_q[count_q[0]] <= pushed;
        count_q <= count_q + 1'b1;
      end
      if (activate_head) held_q[0].active <= 1'b1;
      if (activate_next && pop) held_q[0].active <= 1'b1;
      else if (activate_next) held_q[1].active <= 1'b1;

      if (fired) processed_q <= processed_q + 1'b1;
      if (skip_note && note_accept) begin
        if (cand_invalid_q) invalid_count_q <= invalid_count_q + 1'b1;
        else expired_count_q <= expired_count_q + 1'b1;
        if (!cand_invalid_q) ran_out_q <= 1'b1;
      end
      if (abort && head_valid) aborted_q <= 1'b1;

      unique case (state_q)
        CellIdle: begin
          if (push) state_q <= CellStart;
        end
        CellStart: begin
          alloc_q <= '0;
          slot_q <= 1'b0;
          processed_q <= '0;
          expired_count_q <= '0;
          invalid_count_q <= '0;
          ran_out_q <= 1'b0;
          aborted_q <= abort;
          if (head.error) state_q <= CellDescErr;
          else if (abort) state_q <= CellSummary;
          else state_q <= CellReq;
        end
        CellReq: begin
          if (abort) state_q <= CellSummary;
          else if (lookup_grant) state_q <= CellWait;
        end
        CellWait: begin
          if (abort) begin
            state_q <= CellSummary;
          end else if (lookup_rsp) begin
            cand_q <= build_item(lookup_alloc_rsp);
            cand_invalid_q <= !lookup_alloc_rsp.valid;
            state_q <= CellCand;
          end
        end
        CellCand: begin
          if (abort) begin
            state_q <= CellSummary;
          end else if (advance) begin
            if (last_item) begin
              state_q <= CellSummary;
            end else begin
              slot_q <= !slot_q;
              if (slot_q) alloc_q <= alloc_q + 1'b1;
              state_q <= CellReq;
            end
          end
        end
        CellSummary, CellDescErr: begin
          if (pop) state_q <= (count_q == 2'd2 || push) ? CellStart : CellIdle;
        end
        default: state_q <= CellIdle;
      endcase
    end
  end

  // item fields for the pipeline, with the noise floor added at the grant and the record's
  // valid bit taken separately
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic item_t build_item(input alloc_t record);
    item_t built;
    built = '0;
    built.cell_id = cell_t'(CellIndex);
    built.desc_slot = head.slot;
    built.alloc = alloc_q;
    built.slot = slot_q;
    built.tag = head.tag;
    built.grid_addr = head.grid_addr;
    built.stride = head.stride;
    built.ext_cp = head.ext_cp;
    built.shortened = record.shortened;
    built.first_rb = record.slot[slot_q].first_rb;
    built.num_rb = record.num_rb;
    built.layers = record.layers;
    built.spacing = record.spacing;
    built.smooth = record.smooth;
    built.occ_neg = slot_q ? record.occ : '0;
    built.shift = record.slot[slot_q].shift;
    built.root = record.slot[slot_q].root;
    built.nzc = record.slot[slot_q].nzc;
    built.phase_list = record.slot[slot_q].phase_list;
    built.out_addr = record.out_addr;
    return built;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lookup
  assign lookup_want = state_q == CellReq && !abort;
  assign lookup_desc_slot = head.slot;
  assign lookup_alloc = alloc_q;

  assign cand = cand_q;
  assign cost = cand_q.num_rb;

  // records wait for the cell's item still in the item register
  always_comb begin
    note = '0;
    note.cell_id = cell_t'(CellIndex);
    note.tag = head.tag;
    note.desc_index = head.index;
    note_valid = 1'b0;
    if (!out_holds) begin
      if (skip_note) begin
        note_valid = 1'b1;
        note.kind = NoteSkip;
        note.alloc = alloc_q;
        note.slot = slot_q;
        note.status[StatusInvalid] = cand_invalid_q;
        note.status[StatusExpired] = !cand_invalid_q;
      end else if (state_q == CellSummary) begin
        note_valid = 1'b1;
        note.kind = NoteSummary;
        note.status[StatusExpired] = ran_out_q;
        note.status[StatusAborted] = aborted_q || abort;
        note.completed = processed_q;
        note.expired = expired_count_q;
        note.invalid = invalid_count_q;
        note.aborted = aborted_count;
      end else if (state_q == CellDescErr) begin
        note_valid  = 1'b1;
        note.kind   = NoteDescError;
        note.status = StatusW'(1);
      end
    end
  end

  assign release_valid = pop;
  assign release_slot = head.slot;
  assign busy = head_valid || state_q != CellIdle || out_holds;

  // a candidate is on its way, so the arbiter holds its decision for a few cycles
  assign refilling = !abort && (state_q == CellStart || state_q == CellReq || state_q == CellWait);

  // between two descriptors the cell keeps its place while its next descriptor is held or handed
  // over, for at most HoldCycles, so that a summary note the writer does not take cannot hold back
  // the other cell for longer. The flag is registered. In the cycle it lags the state, a decision
  // either cannot be taken or finds the cell not eligible anyway.
  localparam int unsigned HoldCycles = 32;
  localparam int unsigned HoldCountW = $clog2(HoldCycles + 1);

  logic between;
  logic hold_q;
  logic [HoldCountW-1:0] hold_count_q;

  assign between = (state_q == CellSummary || state_q == CellDescErr) && (count_q == 2'd2 || push)
      && !abort;
  assign hold = hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_count_q <= '0;
    end else if (!between) begin
      hold_q <= 1'b0;
      hold_count_q <= '0;
    end else begin
      hold_q <= hold_count_q != HoldCountW'(HoldCycles);
      if (hold_count_q != HoldCountW'(HoldCycles)) hold_count_q <= hold_count_q + 1'b1;
    end
  end

endmodule
