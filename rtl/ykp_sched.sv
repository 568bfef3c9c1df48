module ykp_sched
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_cap_evt_if.sched cap_evt,
    ykp_fft_done_if.sched fft_done,
    ykp_half_if.sched half,
    ykp_item_if.sched item,
    ykp_release_if.sched recycle,
    ykp_slot_if.sched slot,
    ykp_sched_ctl_if.sched ctl
);

  localparam int unsigned NumOcc = NumCells * NumSlots;
  localparam int unsigned OccW = CellW + SlotW;
  localparam int unsigned CreditW = 7;

  typedef enum logic [1:0] {
    EndIdle  = 2'd0,
    EndKill  = 2'd1,
    EndToken = 2'd2
  } end_state_e;

  // slot configuration used here
  logic [NumOcc-1:0] cfg_two_reps;
  logic [NumOcc-1:0] cfg_short;
  logic [NumOcc-1:0][BudgetW-1:0] cfg_budget;
  logic [NumOcc-1:0][RootCountW-1:0] cfg_root_count;

  for (genvar i = 0; i < NumOcc; i++) begin : g_cfg
    assign cfg_two_reps[i] = slot.cfg[i/NumSlots][i%NumSlots].two_reps;
    assign cfg_short[i] = slot.cfg[i/NumSlots][i%NumSlots].short_seq;
    assign cfg_budget[i] = slot.cfg[i/NumSlots][i%NumSlots].budget;
    assign cfg_root_count[i] = slot.cfg[i/NumSlots][i%NumSlots].root_count;
  end

  // occasion records
  logic [NumCells-1:0] head_valid;
  slot_t [NumCells-1:0] head_slot;
  exp_t [NumCells-1:0] head_emax;
  logic [NumCells-1:0][1:0][NumAntennas-1:0][ExpW-1:0] head_exponent;
  half_t [NumCells-1:0][1:0] head_half;
  logic [NumCells-1:0] gen_done;
  slot_t [NumCells-1:0] gen_done_slot;
  logic [NumOcc-1:0] ending;
  occ_status_e [NumOcc-1:0] end_status;
  exp_t [NumOcc-1:0] occ_emax;
  logic token_sent;
  logic [OccW-1:0] token_index;

  ykp_sched_occ u_occ (
      .clk            (clk),
      .rst_n          (rst_n),
      .cap_valid      (cap_evt.valid),
      .cap_evt        (cap_evt.evt),
      .cap_ready      (cap_evt.ready),
      .fft_valid      (fft_done.valid),
      .fft_done       (fft_done.done),
      .fft_ready      (fft_done.ready),
      .cfg_two_reps   (cfg_two_reps),
      .cfg_budget     (cfg_budget),
      .abort          (ctl.cell_abort),
      .head_valid     (head_valid),
      .head_slot      (head_slot),
      .head_emax      (head_emax),
      .head_exponent  (head_exponent),
      .head_half      (head_half),
      .gen_done       (gen_done),
      .gen_done_slot  (gen_done_slot),
      .ending         (ending),
      .end_status     (end_status),
      .occ_emax       (occ_emax),
      .token_sent     (token_sent),
      .token_index    (token_index),
      .slot_free      (recycle.slot_free),
      .slot_free_cell (recycle.slot_cell),
      .slot_free_index(recycle.slot_index),
      .half_state     (half.state),
      .fe_take        (half.fe_take),
      .fe_take_cell   (half.fe_take_cell),
      .fe_take_half   (half.fe_take_half),
      .sched_free     (half.sched_free),
      .sched_free_cell(half.sched_free_cell),
      .sched_free_half(half.sched_free_half),
      .corr_busy      (fft_done.corr_busy),
      .owed           (ctl.owed)
  );

  // item generators
  logic [NumCells-1:0] lookup_req;
  root_pos_t [NumCells-1:0] lookup_pos;
  slot_t [NumCells-1:0] lookup_slot;
  logic [NumCells-1:0] lookup_grant;
  logic [NumCells-1:0] lookup_data_valid;
  logic [NumCells-1:0] cand_valid;
  item_t [NumCells-1:0] cand_item;
  logic [NumCells-1:0] gen_busy;
  logic [NumCells-1:0] gen_grant;

  for (genvar c = 0; c < NumCells; c++) begin : g_gen
    ykp_sched_gen #(
        .Cell(cell_t'(c))
    ) u_gen (
        .clk              (clk),
        .rst_n            (rst_n),
        .head_valid       (head_valid[c]),
        .head_slot        (head_slot[c]),
        .head_two_reps    (cfg_two_reps[c*NumSlots+int'(head_slot[c])]),
        .head_short       (cfg_short[c*NumSlots+int'(head_slot[c])]),
        .head_root_count  (cfg_root_count[c*NumSlots+int'(head_slot[c])]),
        .head_emax        (head_emax[c]),
        .head_exponent    (head_exponent[c]),
        .head_half        (head_half[c]),
        .lookup_req       (lookup_req[c]),
        .lookup_pos       (lookup_pos[c]),
        .lookup_slot      (lookup_slot[c]),
        .lookup_grant     (lookup_grant[c]),
        .lookup_data_valid(lookup_data_valid[c]),
        .lookup_data      (slot.root_data),
        .cand_valid       (cand_valid[c]),
        .cand_item        (cand_item[c]),
        .busy             (gen_busy[c]),
        .grant            (gen_grant[c]),
        .finished         (gen_done[c]),
        .finished_slot    (gen_done_slot[c])
    );
  end

  // root list port, one lookup per cycle
  cell_t lookup_last_q;
  logic  lookup_addr_valid_q;
  logic  lookup_data_pending_q;
  cell_t lookup_data_cell_q;

  always_comb begin
    lookup_grant = '0;
    if (lookup_req == '1) lookup_grant[~lookup_last_q] = 1'b1;
    else lookup_grant = lookup_req;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_last_q <= '0;
      lookup_addr_valid_q <= 1'b0;
      lookup_data_pending_q <= 1'b0;
      slot.root_cell <= '0;
      slot.root_slot <= '0;
      slot.root_pos <= '0;
    end else begin
      lookup_addr_valid_q   <= lookup_req != '0;
      lookup_data_pending_q <= lookup_addr_valid_q;
      if (lookup_req != '0) begin
        lookup_last_q  <= lookup_grant[1] ? cell_t'(1) : cell_t'(0);
        slot.root_cell <= lookup_grant[1] ? cell_t'(1) : cell_t'(0);
        slot.root_slot <= lookup_grant[1] ? lookup_slot[1] : lookup_slot[0];
        slot.root_pos  <= lookup_grant[1] ? lookup_pos[1] : lookup_pos[0];
      end
    end
  end

  always_ff @(posedge clk) lookup_data_cell_q <= slot.root_cell;

  for (genvar c = 0; c < NumCells; c++) begin : g_lookup
    assign lookup_data_valid[c] = lookup_data_pending_q && lookup_data_cell_q == cell_t'(c);
  end

  // output register
  logic  out_valid_q;
  item_t out_item_q;
  logic  out_free;
  logic  accept;

  assign accept = item.valid && item.ready;
  assign out_free = !out_valid_q || item.ready;
  assign item.valid = out_valid_q && rst_n;
  assign item.item = out_item_q;

  // end tokens, one occasion at a time
  end_state_e end_state_q;
  logic [OccW-1:0] end_index_q;
  logic end_killed_q;
  logic [OccW-1:0] end_pick;
  logic end_pick_valid;
  logic end_blocked;
  logic end_needs_kill;
  logic token_load;
  cell_t end_last_cell_q;

  always_comb begin
    end_pick_valid = 1'b0;
    end_pick = '0;
    // start the search in the cell that did not end last
    for (int k = 0; k < NumOcc; k++) begin
      logic [OccW-1:0] index;
      index = OccW'(k) + {~end_last_cell_q, SlotW'(0)};
      if (ending[index] && !end_pick_valid) begin
        end_pick_valid = 1'b1;
        end_pick = index;
      end
    end
  end

  assign end_blocked = out_valid_q && !accept && out_item_q.kind == ItemIfft
      && {out_item_q.cell_id, out_item_q.slot} == end_index_q;
  assign end_needs_kill = end_status[end_index_q] == StatusExpired
      || end_status[end_index_q] == StatusAborted;
  assign token_load = end_state_q == EndToken && out_free && (end_killed_q || !end_needs_kill);
  assign token_sent = token_load;
  assign token_index = end_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_state_q <= EndIdle;
      end_index_q <= '0;
      end_killed_q <= 1'b0;
      end_last_cell_q <= '0;
      item.kill <= 1'b0;
      item.kill_cell <= '0;
      item.kill_slot <= '0;
      ctl.expired <= '0;
    end else begin
      item.kill   <= 1'b0;
      ctl.expired <= '0;
      unique case (end_state_q)
        EndIdle: begin
          if (end_pick_valid) begin
            end_index_q  <= end_pick;
            end_killed_q <= 1'b0;
            end_state_q  <= EndKill;
          end
        end
        EndKill: begin
          if (!end_blocked) begin
            if (end_needs_kill) begin
              item.kill <= 1'b1;
              item.kill_cell <= end_index_q[OccW-1-:CellW];
              item.kill_slot <= end_index_q[SlotW-1:0];
              end_killed_q <= 1'b1;
            end
            end_state_q <= EndToken;
          end
        end
        EndToken: begin
          if (token_load) begin
            end_state_q <= EndIdle;
            end_last_cell_q <= end_index_q[OccW-1-:CellW];
            if (end_status[end_index_q] == StatusExpired) begin
              ctl.expired[end_index_q[OccW-1-:CellW]] <= 1'b1;
            end
          end else if (end_needs_kill && !end_killed_q) begin
            // an abort turned an ok end into an aborted one after the kill step
            end_state_q <= EndKill;
          end
        end
        default: end_state_q <= EndIdle;
      endcase
    end
  end

  // pdp buffers
  logic [NumCells-1:0][NumPdpBufs-1:0] buf_busy_q;
  logic [NumCells-1:0][NumPdpBufs-1:0] buf_open_q;
  slot_t [NumCells-1:0][NumPdpBufs-1:0] buf_owner_q;
  logic [NumCells-1:0] gen_buf_q;
  logic [NumCells-1:0] buf_avail;
  logic [NumCells-1:0] buf_pick;

  for (genvar c = 0; c < NumCells; c++) begin : g_buf
    assign buf_avail[c] = buf_busy_q[c] != '1;
    assign buf_pick[c]  = buf_busy_q[c][0];
  end

  // arbiter
  logic decide;
  logic [NumCells-1:0] eligible;
  logic [NumCells-1:0] waiting;
  logic [NumCells-1:0] short_item;
  logic grant;
  cell_t grant_cell;
  logic replenish;
  logic [NumCells-1:0][CreditW-1:0] credit;

  for (genvar c = 0; c < NumCells; c++) begin : g_elig
    assign eligible[c]   = cand_valid[c] && (!cand_item[c].first || buf_avail[c]);
    assign waiting[c]    = cand_valid[c] && cand_item[c].first && !buf_avail[c];
    assign short_item[c] = cand_item[c].short_seq;
    assign gen_grant[c]  = grant && grant_cell == cell_t'(c);
  end

  assign decide = out_free && !token_load && gen_busy == '0;

  // weights enter a register before the credit logic, which keeps the host's register read off
  // the path to the generators
  logic [NumCells-1:0][WeightW-1:0] weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) weight_q <= '0;
    else weight_q <= ctl.weight;
  end

  ykp_sched_arb #(
      .CreditW(CreditW)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .decide    (decide),
      .eligible  (eligible),
      .waiting   (waiting),
      .short_item(short_item),
      .weight    (weight_q),
      .grant     (grant),
      .grant_cell(grant_cell),
      .replenish (replenish),
      .credit    (credit)
  );

  logic unused_arb;
  assign unused_arb = ^{replenish, credit};

  // granted item with its pdp buffer
  item_t grant_item;
  always_comb begin
    grant_item = cand_item[grant_cell];
    grant_item.pdp_buf = grant_item.first ? buf_pick[grant_cell] : gen_buf_q[grant_cell];
  end

  // end token
  item_t token_item;
  always_comb begin
    token_item = '0;
    token_item.kind = ItemEnd;
    token_item.cell_id = end_index_q[OccW-1-:CellW];
    token_item.slot = end_index_q[SlotW-1:0];
    token_item.short_seq = cfg_short[end_index_q];
    token_item.root_exp = occ_emax[end_index_q];
    token_item.status = end_status[end_index_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (token_load) begin
      out_valid_q <= 1'b1;
    end else if (grant) begin
      out_valid_q <= 1'b1;
    end else if (accept) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (token_load) out_item_q <= token_item;
    else if (grant) out_item_q <= grant_item;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_busy_q <= '0;
      buf_open_q <= '0;
      gen_buf_q  <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        for (int b = 0; b < NumPdpBufs; b++) begin
          if (recycle.buf_free && recycle.buf_cell == cell_t'(c) && recycle.buf_index == b[0]) begin
            buf_busy_q[c][b] <= 1'b0;
          end
          // A killed root whose last item was never granted gets no pdp_done, so its buffer is
          // returned here. The correlator writes the buffer no more after the kill cycle.
          if (item.kill && item.kill_cell == cell_t'(c) && buf_open_q[c][b]
              && buf_owner_q[c][b] == item.kill_slot) begin
            buf_busy_q[c][b] <= 1'b0;
            buf_open_q[c][b] <= 1'b0;
          end
        end
        if (gen_grant[c] && cand_item[c].first) begin
          buf_busy_q[c][buf_pick[c]] <= 1'b1;
          buf_open_q[c][buf_pick[c]] <= !cand_item[c].last;
          gen_buf_q[c] <= buf_pick[c];
        end else if (gen_grant[c] && cand_item[c].last) begin
          buf_open_q[c][gen_buf_q[c]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (gen_grant[c] && cand_item[c].first) buf_owner_q[c][buf_pick[c]] <= cand_item[c].slot;
    end
  end

endmodule
