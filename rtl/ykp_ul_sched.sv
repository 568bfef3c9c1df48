module ykp_ul_sched
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ykp_ul_desc_if.sched  desc,
    ykp_ul_alloc_if.sched alloc,
    ykp_ul_item_if.sched  item,
    ykp_ul_note_if.sched  note,
    ykp_ul_ctl_if.sched   ctl
);

  localparam int unsigned CreditW = 11;

  logic [NumCells-1:0] push;
  logic [NumCells-1:0] full;
  logic [NumCells-1:0] lookup_want;
  logic [NumCells-1:0][DescSlotW-1:0] lookup_desc_slot;
  logic [NumCells-1:0][AllocW-1:0] lookup_alloc;
  logic [NumCells-1:0] lookup_grant;
  logic [NumCells-1:0] lookup_rsp;
  logic [NumCells-1:0] eligible;
  logic [NumCells-1:0][RbW-1:0] cost;
  item_t [NumCells-1:0] cand;
  logic [NumCells-1:0] cell_grant;
  logic [NumCells-1:0] out_holds;
  logic [NumCells-1:0] fired;
  logic [NumCells-1:0] note_valid;
  note_t [NumCells-1:0] cell_note;
  logic [NumCells-1:0] note_accept;
  logic [NumCells-1:0] refilling;
  logic [NumCells-1:0] hold;
  logic [NumCells-1:0] release_valid;
  logic [NumCells-1:0][DescSlotW-1:0] release_slot;

  // lookup request register and the cell of each answer
  logic lookup_valid_q;
  cell_t lookup_cell_q;
  logic [DescSlotW-1:0] lookup_slot_q;
  logic [AllocW-1:0] lookup_alloc_q;
  cell_t lookup_pick;
  cell_t lookup_last_q;
  cell_t [1:0] answer_cell_q;

  // arbiter and item register
  logic [NumCells-1:0] eligible_q;
  logic [NumCells-1:0] abort_q;
  logic [NumCells-1:0][CellWeightW-1:0] weight_q;
  logic [NumCells-1:0] abort_rise;
  logic decide;
  logic grant;
  logic stall;
  cell_t grant_cell;
  logic replenish;
  logic [NumCells-1:0][CreditW-1:0] credit;
  logic out_valid_q;
  item_t out_item_q;
  cell_t out_cell;

  // note select
  cell_t note_pick;
  cell_t note_sel_q;

  // release register
  logic release_valid_q;
  cell_t release_cell_q;
  logic [DescSlotW-1:0] release_slot_q;

  // cells
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assign push[c] = desc.valid && desc.cell_id == cell_t'(c) && !full[c];
    assign lookup_grant[c] = lookup_want[c] && lookup_pick == cell_t'(c);
    assign lookup_rsp[c] = alloc.rsp_valid && answer_cell_q[1] == cell_t'(c);
    assign cell_grant[c] = grant && grant_cell == cell_t'(c);
    assign out_holds[c] = out_valid_q && out_cell == cell_t'(c);
    assign fired[c] = item.fire && out_cell == cell_t'(c);
    assign note_accept[c] = note.valid && note.ready && note_pick == cell_t'(c);

    ykp_ul_sched_cell #(
        .CellIndex(c)
    ) u_cell (
        .clk             (clk),
        .rst_n           (rst_n),
        .abort           (ctl.abort[c]),
        .abort_held      (abort_q[c]),
        .budget          (ctl.budget[c]),
        .push            (push[c]),
        .push_slot       (desc.desc_slot),
        .push_index      (desc.desc_index),
        .push_error      (desc.desc_error),
        .push_tag        (desc.tag),
        .push_grid_addr  (desc.grid_addr),
        .push_stride     (desc.stride),
        .push_ext_cp     (desc.ext_cp),
        .push_alloc_count(desc.alloc_count),
        .full            (full[c]),
        .lookup_want     (lookup_want[c]),
        .lookup_desc_slot(lookup_desc_slot[c]),
        .lookup_alloc    (lookup_alloc[c]),
        .lookup_grant    (lookup_grant[c]),
        .lookup_rsp      (lookup_rsp[c]),
        .lookup_alloc_rsp(alloc.rsp_alloc),
        .eligible        (eligible[c]),
        .cost            (cost[c]),
        .cand            (cand[c]),
        .grant           (cell_grant[c]),
        .out_holds       (out_holds[c]),
        .fired           (fired[c]),
        .note_valid      (note_valid[c]),
        .note            (cell_note[c]),
        .note_accept     (note_accept[c]),
        .refilling       (refilling[c]),
        .hold            (hold[c]),
        .release_valid   (release_valid[c]),
        .release_slot    (release_slot[c]),
        .busy            (ctl.sched_busy[c])
    );
  end

  assign desc.ready = !full[desc.cell_id];

  // allocation lookups, one per cycle
  always_comb begin
    if (lookup_want == '1) lookup_pick = ~lookup_last_q;
    else lookup_pick = lookup_want[1] ? cell_t'(1) : cell_t'(0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_cell_q  <= '0;
      lookup_slot_q  <= '0;
      lookup_alloc_q <= '0;
      lookup_last_q  <= cell_t'(1);
      answer_cell_q  <= '0;
    end else begin
      lookup_valid_q <= lookup_want != '0;
      if (lookup_want != '0) begin
        lookup_cell_q  <= lookup_pick;
        lookup_slot_q  <= lookup_desc_slot[lookup_pick];
        lookup_alloc_q <= lookup_alloc[lookup_pick];
        lookup_last_q  <= lookup_pick;
      end
      answer_cell_q <= {answer_cell_q[0], lookup_cell_q};
    end
  end

  assign alloc.req_valid = lookup_valid_q;
  assign alloc.req_cell = lookup_cell_q;
  assign alloc.req_desc_slot = lookup_slot_q;
  assign alloc.req_alloc = lookup_alloc_q;

  // no decision while a cell is still looking up its next item, which would otherwise count as
  // not eligible and lose its place in the round
  assign decide = !out_valid_q && refilling == '0 && abort_rise == '0 && eligible_q == eligible;

  // the arbiter works on the eligible cells, the aborts and the weights of the previous cycle, off
  // the paths from the sequencers and the ports to the credits. It takes no decision in a cycle in
  // which the eligible cells differ from those it sees or an abort rises.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eligible_q <= '0;
      abort_q <= '0;
      weight_q <= '0;
    end else begin
      eligible_q <= eligible;
      abort_q <= ctl.abort;
      weight_q <= ctl.weight;
    end
  end

  assign abort_rise = ctl.abort & ~abort_q;

  // deficit-weighted round robin into the item register
  ykp_ul_sched_arb #(
      .CostW      (RbW),
      .QuantumUnit(MaxRb),
      .CreditW    (CreditW)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .decide    (decide),
      .eligible  (eligible_q),
      .hold      (hold),
      .cost      (cost),
      .weight    (weight_q),
      .grant     (grant),
      .stall     (stall),
      .grant_cell(grant_cell),
      .replenish (replenish),
      .credit    (credit)
  );

  assign out_cell = out_item_q.cell_id;

  // an item waiting here is withdrawn when its cell aborts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_item_q  <= '0;
    end else begin
      if (grant) begin
        out_valid_q <= 1'b1;
        out_item_q <= cand[grant_cell];
        out_item_q.noise_floor <= ctl.noise_floor[grant_cell];
      end else if (item.fire || (out_valid_q && ctl.abort[out_cell])) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign item.item  = out_item_q;

  assign item.valid = out_valid_q && !ctl.abort[out_cell];

  // a cell whose note is refused gives way to the other cell's note
  always_comb begin
    if (note_valid[note_sel_q]) note_pick = note_sel_q;
    else note_pick = ~note_sel_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      note_sel_q <= '0;
    end else if (note.valid && (note.ready || note_valid[~note_pick])) begin
      note_sel_q <= ~note_pick;
    end else begin
      note_sel_q <= note_pick;
    end
  end

  assign note.valid = note_valid != '0;
  assign note.note  = cell_note[note_pick];

  // descriptor slots go back to the host once the last record is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_cell_q  <= '0;
      release_slot_q  <= '0;
    end else begin
      release_valid_q <= release_valid != '0;
      release_cell_q  <= release_valid[1] ? cell_t'(1) : cell_t'(0);
      release_slot_q  <= release_valid[1] ? release_slot[1] : release_slot[0];
    end
  end

  assign desc.release_valid = release_valid_q;
  assign desc.release_cell  = release_cell_q;
  assign desc.release_slot  = release_slot_q;

  logic unused_arb;
  assign unused_arb = ^{replenish, stall, credit};

endmodule
