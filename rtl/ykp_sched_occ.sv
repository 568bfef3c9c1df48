module ykp_sched_occ
  import ykp_pkg::*;
#(
    localparam int unsigned NumOcc = NumCells * NumSlots,
    localparam int unsigned OccW   = CellW + SlotW
) (
    input logic clk,
    input logic rst_n,

    // capture events and transforms
    input logic cap_valid,
    input cap_evt_t cap_evt,
    output logic cap_ready,
    input logic fft_valid,
    input fft_done_t fft_done,
    output logic fft_ready,

    // per-slot configuration
    input logic [NumOcc-1:0] cfg_two_reps,
    input logic [NumOcc-1:0][BudgetW-1:0] cfg_budget,

    input logic [NumCells-1:0] abort,

    // item generators
    output logic [NumCells-1:0] head_valid,
    output slot_t [NumCells-1:0] head_slot,
    output exp_t [NumCells-1:0] head_emax,
    output logic [NumCells-1:0][1:0][NumAntennas-1:0][ExpW-1:0] head_exponent,
    output half_t [NumCells-1:0][1:0] head_half,
    input logic [NumCells-1:0] gen_done,
    input slot_t [NumCells-1:0] gen_done_slot,

    // end tokens
    output logic [NumOcc-1:0] ending,
    output occ_status_e [NumOcc-1:0] end_status,
    output exp_t [NumOcc-1:0] occ_emax,
    input logic token_sent,
    input logic [OccW-1:0] token_index,

    // slot returned by the detector
    input logic  slot_free,
    input cell_t slot_free_cell,
    input slot_t slot_free_index,

    // half release
    input half_state_e [NumCells-1:0][NumHalves-1:0] half_state,
    input logic fe_take,
    input cell_t fe_take_cell,
    input half_t fe_take_half,
    output logic sched_free,
    output cell_t sched_free_cell,
    output half_t sched_free_half,

    output logic [NumCells-1:0] corr_busy,
    output logic [NumCells-1:0] owed
);

  typedef enum logic [2:0] {
    OccIdle   = 3'd0,
    OccOpen   = 3'd1,
    OccWait   = 3'd2,
    OccQueued = 3'd3,
    OccEnding = 3'd4,
    OccClosed = 3'd5
  } occ_state_e;

  localparam int unsigned QueueDepth = 2;

  // event intake
  // Each source has a register of its own and a transform result is taken first, so
  // cap_ready comes from registers and never waits on fft_valid.
  logic intake_en_q;
  logic ev_fft_q;
  logic cap_held_q;
  logic ev_cap;
  cap_evt_t ev_cap_evt_q;
  fft_done_t ev_fft_done_q;

  // reset gates the readies so that nothing is taken while the flops are still unknown
  assign fft_ready = intake_en_q && rst_n;
  assign cap_ready = fft_ready && !(cap_held_q && ev_fft_q);
  assign ev_cap = cap_held_q && !ev_fft_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_en_q <= 1'b0;
      ev_fft_q <= 1'b0;
      cap_held_q <= 1'b0;
    end else begin
      intake_en_q <= 1'b1;
      ev_fft_q <= fft_valid && fft_ready;
      if (cap_ready) cap_held_q <= cap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_ready) ev_cap_evt_q <= cap_evt;
    ev_fft_done_q <= fft_done;
  end

  // records
  occ_state_e [NumOcc-1:0] st_q;
  occ_status_e [NumOcc-1:0] status_q;
  logic [NumOcc-1:0][1:0] got_q;
  logic [NumOcc-1:0][1:0] own_q;
  half_t [NumOcc-1:0][1:0] half_q;
  logic [NumOcc-1:0][1:0][NumAntennas-1:0][ExpW-1:0] exponent_q;
  exp_t [NumOcc-1:0] emax_q;
  logic [NumOcc-1:0] doom_q;
  logic [NumOcc-1:0][1:0] owed_q;
  logic [NumOcc-1:0][BudgetW-1:0] budget_q;

  // queue of ready occasions per cell
  logic [NumCells-1:0][QueueDepth-1:0] q_valid_q;
  slot_t [NumCells-1:0][QueueDepth-1:0] q_slot_q;

  // largest exponent of the event, as a tree of pairs
  exp_t [1:0] ev_pair_max;
  exp_t ev_max;

  for (genvar p = 0; p < 2; p++) begin : g_ev_pair
    exp_t low;
    exp_t high;
    assign low = exp_t'(ev_fft_done_q.exponent[2*p]);
    assign high = exp_t'(ev_fft_done_q.exponent[2*p+1]);
    assign ev_pair_max[p] = (high > low) ? high : low;
  end

  assign ev_max = (ev_pair_max[1] > ev_pair_max[0]) ? ev_pair_max[1] : ev_pair_max[0];

  // the event raises an occasion's maximum when any of its exponents does; the four compares
  // run beside the tree above, which keeps the maximum off the enable path
  logic [NumOcc-1:0] ev_raises;

  always_comb begin
    for (int i = 0; i < NumOcc; i++) begin
      ev_raises[i] = 1'b0;
      for (int a = 0; a < NumAntennas; a++) begin
        if (exp_t'(ev_fft_done_q.exponent[a]) > emax_q[i]) ev_raises[i] = 1'b1;
      end
    end
  end

  logic [OccW-1:0] ev_fft_index;
  logic [OccW-1:0] ev_cap_index;
  assign ev_fft_index = {ev_fft_done_q.cell_id, ev_fft_done_q.slot};
  assign ev_cap_index = {ev_cap_evt_q.cell_id, ev_cap_evt_q.slot};

  // owner of a reclaimed half
  logic [NumOcc-1:0][1:0] reclaim_hit;
  always_comb begin
    reclaim_hit = '0;
    for (int i = 0; i < NumOcc; i++) begin
      for (int p = 0; p < 2; p++) begin
        reclaim_hit[i][p] = ev_cap && ev_cap_evt_q.kind == CapReclaim
            && ev_cap_evt_q.cell_id == cell_t'(i / NumSlots)
            && own_q[i][p] && half_q[i][p] == ev_cap_evt_q.half;
      end
    end
  end

  // slot returned by the detector
  logic [NumOcc-1:0] slot_release;
  for (genvar i = 0; i < NumOcc; i++) begin : g_release
    assign slot_release[i] = slot_free && {slot_free_cell, slot_free_index} == OccW'(i)
        && st_q[i] == OccClosed;
  end

  // occasions ready for the queue
  logic [NumOcc-1:0] ready;
  logic [NumOcc-1:0][1:0] need;
  for (genvar i = 0; i < NumOcc; i++) begin : g_ready
    assign need[i]  = cfg_two_reps[i] ? 2'b11 : 2'b01;
    assign ready[i] = st_q[i] == OccWait && (got_q[i] & need[i]) == need[i];
  end

  // ends decided this cycle
  logic [NumOcc-1:0] end_now;
  occ_status_e [NumOcc-1:0] end_now_status;
  logic [NumOcc-1:0] push_now;
  logic [NumCells-1:0][QueueDepth-1:0] q_valid_d;
  slot_t [NumCells-1:0][QueueDepth-1:0] q_slot_d;

  always_comb begin
    end_now = '0;
    end_now_status = '{default: StatusOk};
    push_now = '0;

    for (int i = 0; i < NumOcc; i++) begin
      // capture outcomes from the front end
      if (ev_cap && ev_cap_index == OccW'(i) && (st_q[i] == OccIdle || st_q[i] == OccOpen)) begin
        unique case (ev_cap_evt_q.kind)
          CapIncomplete: begin
            end_now[i] = 1'b1;
            end_now_status[i] = StatusIncomplete;
          end
          CapOverrun: begin
            end_now[i] = 1'b1;
            end_now_status[i] = StatusOverrun;
          end
          CapAborted: begin
            end_now[i] = 1'b1;
            end_now_status[i] = StatusAborted;
          end
          CapDone: begin
            if (doom_q[i]) begin
              end_now[i] = 1'b1;
              end_now_status[i] = StatusExpired;
            end
          end
          default: ;
        endcase
      end

      // the generator reports its last grant a cycle late, and that end wins over a budget or
      // reclaim of the same cycle, as it would have at the grant itself
      if (st_q[i] == OccWait || st_q[i] == OccQueued) begin
        if (abort[i/NumSlots]) begin
          end_now[i] = 1'b1;
          end_now_status[i] = StatusAborted;
        end else if (st_q[i] == OccQueued && gen_done[i/NumSlots]
                     && gen_done_slot[i/NumSlots] == slot_t'(i % NumSlots)) begin
          end_now[i] = 1'b1;
          end_now_status[i] = StatusOk;
        end else if (budget_q[i] == '0 || reclaim_hit[i] != '0) begin
          end_now[i] = 1'b1;
          end_now_status[i] = StatusExpired;
        end
      end
    end

    // queue upkeep: drop ended entries and append a ready occasion when the queue had room at
    // the start of the cycle. A ready occasion that finds two queued expires the oldest, and
    // joins in the next cycle.
    q_valid_d = q_valid_q;
    q_slot_d  = q_slot_q;
    for (int c = 0; c < NumCells; c++) begin
      logic [QueueDepth-1:0] keep;
      logic [OccW-1:0] ready_index;
      logic ready_any;
      logic [OccW-1:0] head_index;
      for (int k = 0; k < QueueDepth; k++) begin
        keep[k] = q_valid_q[c][k] && !end_now[c*NumSlots+int'(q_slot_q[c][k])];
      end
      head_index  = OccW'(c * NumSlots + int'(q_slot_q[c][0]));

      ready_any   = 1'b0;
      ready_index = '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (ready[c*NumSlots+s] && !end_now[c*NumSlots+s] && !ready_any) begin
          ready_any   = 1'b1;
          ready_index = OccW'(c * NumSlots + s);
        end
      end

      if (q_valid_q[c] == '1 && ready_any && keep == '1) begin
        end_now[head_index] = 1'b1;
        end_now_status[head_index] = StatusExpired;
        keep[0] = 1'b0;
      end

      if (!keep[0] && keep[1]) begin
        q_valid_d[c][0] = 1'b1;
        q_slot_d[c][0]  = q_slot_q[c][1];
        q_valid_d[c][1] = 1'b0;
      end else begin
        q_valid_d[c] = keep;
      end

      if (ready_any && !q_valid_q[c][1]) begin
        push_now[ready_index] = 1'b1;
        if (q_valid_d[c][0]) begin
          q_valid_d[c][1] = 1'b1;
          q_slot_d[c][1]  = ready_index[SlotW-1:0];
        end else begin
          q_valid_d[c][0] = 1'b1;
          q_slot_d[c][0]  = ready_index[SlotW-1:0];
        end
      end
    end
  end

  // transforms still owed by ended occasions, taken from the end cause without the queue logic
  logic [NumOcc-1:0][1:0] owed_set;
  logic [NumOcc-1:0][1:0] owed_clear;
  for (genvar i = 0; i < NumOcc; i++) begin : g_owed
    logic cap_end;
    logic wait_end;
    logic [1:0] arriving;

    assign cap_end = ev_cap && ev_cap_index == OccW'(i)
        && (st_q[i] == OccIdle || st_q[i] == OccOpen) && (ev_cap_evt_q.kind == CapIncomplete
        || ev_cap_evt_q.kind == CapAborted || (ev_cap_evt_q.kind == CapDone && doom_q[i]));
    assign wait_end = st_q[i] == OccWait
        && (abort[i/NumSlots] || budget_q[i] == '0 || reclaim_hit[i] != '0);
    assign arriving = (ev_fft_q && ev_fft_index == OccW'(i)) ? (ev_fft_done_q.rep ? 2'b10 : 2'b01)
        : 2'b00;

    assign owed_clear[i] = owed_q[i] & arriving;

    always_comb begin
      owed_set[i] = '0;
      if (cap_end) owed_set[i] = ev_cap_evt_q.handed & need[i] & ~got_q[i];
      else if (wait_end) owed_set[i] = need[i] & ~got_q[i] & ~arriving;
    end
  end

  // record updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_q <= '{default: OccIdle};
      status_q <= '{default: StatusOk};
      got_q <= '0;
      own_q <= '0;
      doom_q <= '0;
      owed_q <= '0;
      budget_q <= '0;
      q_valid_q <= '0;
      q_slot_q <= '0;
    end else begin
      q_valid_q <= q_valid_d;
      q_slot_q  <= q_slot_d;

      for (int i = 0; i < NumOcc; i++) begin
        // budget runs from CapDone until the occasion ends
        if ((st_q[i] == OccWait || st_q[i] == OccQueued) && budget_q[i] != '0) begin
          budget_q[i] <= budget_q[i] - BudgetW'(1);
        end

        for (int p = 0; p < 2; p++) begin
          if (reclaim_hit[i][p]) own_q[i][p] <= 1'b0;
        end
        if (reclaim_hit[i] != '0 && st_q[i] == OccOpen) doom_q[i] <= 1'b1;

        // transform finished
        if (ev_fft_q && ev_fft_index == OccW'(i)) begin
          if (!owed_q[i][ev_fft_done_q.rep]
              && (st_q[i] == OccIdle || st_q[i] == OccOpen || st_q[i] == OccWait)) begin
            got_q[i][ev_fft_done_q.rep] <= 1'b1;
            own_q[i][ev_fft_done_q.rep] <= 1'b1;
            half_q[i][ev_fft_done_q.rep] <= ev_fft_done_q.half;
            exponent_q[i][ev_fft_done_q.rep] <= ev_fft_done_q.exponent;
            if (st_q[i] == OccIdle) begin
              st_q[i] <= OccOpen;
              got_q[i][!ev_fft_done_q.rep] <= 1'b0;
              own_q[i][!ev_fft_done_q.rep] <= 1'b0;
              doom_q[i] <= 1'b0;
              emax_q[i] <= ev_max;
            end else if (got_q[i] == '0 || ev_raises[i]) begin
              emax_q[i] <= ev_max;
            end
          end
        end

        // capture complete: the budget starts
        if (ev_cap && ev_cap_index == OccW'(i) && ev_cap_evt_q.kind == CapDone
            && (st_q[i] == OccIdle || st_q[i] == OccOpen)) begin
          st_q[i] <= OccWait;
          budget_q[i] <= cfg_budget[i];
        end

        if (push_now[i]) st_q[i] <= OccQueued;

        owed_q[i] <= (owed_q[i] & ~owed_clear[i]) | owed_set[i];

        if (end_now[i]) begin
          st_q[i] <= OccEnding;
          status_q[i] <= end_now_status[i];
        end

        // an abort also reaches an ok end whose token is still waiting
        if (st_q[i] == OccEnding && status_q[i] == StatusOk && abort[i/NumSlots]) begin
          status_q[i] <= StatusAborted;
        end

        if (token_sent && token_index == OccW'(i) && st_q[i] == OccEnding) st_q[i] <= OccClosed;

        if (slot_release[i]) begin
          st_q[i]   <= OccIdle;
          got_q[i]  <= '0;
          own_q[i]  <= '0;
          doom_q[i] <= 1'b0;
        end
      end
    end
  end

  // halves waiting to be freed
  logic [NumCells-1:0][NumHalves-1:0] free_pend_q;
  logic [NumCells-1:0][NumHalves-1:0] free_set;
  logic [NumCells-1:0][NumHalves-1:0] free_drop;
  logic [NumCells-1:0][NumHalves-1:0] free_pick;

  always_comb begin
    free_set = '0;
    for (int i = 0; i < NumOcc; i++) begin
      if (slot_release[i]) begin
        for (int p = 0; p < 2; p++) begin
          if (own_q[i][p]) free_set[i/NumSlots][half_q[i][p]] = 1'b1;
        end
      end
    end
    if (ev_fft_q) begin
      if (owed_q[ev_fft_index][ev_fft_done_q.rep] || !(st_q[ev_fft_index] == OccIdle
          || st_q[ev_fft_index] == OccOpen || st_q[ev_fft_index] == OccWait)) begin
        free_set[ev_fft_done_q.cell_id][ev_fft_done_q.half] = 1'b1;
      end
    end
  end

  // a half that the front end takes in this cycle, or that is being freed, is not picked, so a
  // registered free always finds its half still in CORRELATE
  logic [NumCells-1:0][NumHalves-1:0] free_busy;
  logic pick_any;
  cell_t pick_cell;
  half_t pick_half;

  always_comb begin
    free_busy = '0;
    if (fe_take) free_busy[fe_take_cell][fe_take_half] = 1'b1;
    if (sched_free) free_busy[sched_free_cell][sched_free_half] = 1'b1;
  end

  always_comb begin
    free_drop = '0;
    free_pick = '0;
    pick_any  = 1'b0;
    pick_cell = '0;
    pick_half = '0;
    for (int c = 0; c < NumCells; c++) begin
      for (int h = 0; h < NumHalves; h++) begin
        if (half_state[c][h] == HalfFree || half_state[c][h] == HalfCapture) free_drop[c][h] = 1'b1;
        if (free_pend_q[c][h] && half_state[c][h] == HalfCorrelate && !free_busy[c][h]
            && !pick_any) begin
          pick_any = 1'b1;
          pick_cell = cell_t'(c);
          pick_half = half_t'(h);
          free_pick[c][h] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_pend_q <= '0;
      sched_free <= 1'b0;
      sched_free_cell <= '0;
      sched_free_half <= '0;
    end else begin
      free_pend_q <= (free_pend_q & ~free_drop & ~free_pick) | free_set;
      sched_free <= pick_any;
      sched_free_cell <= pick_cell;
      sched_free_half <= pick_half;
    end
  end

  // outputs
  for (genvar c = 0; c < NumCells; c++) begin : g_head
    logic [OccW-1:0] index;
    assign index = {cell_t'(c), q_slot_q[c][0]};
    assign head_valid[c] = q_valid_q[c][0];
    assign head_slot[c] = q_slot_q[c][0];
    assign head_emax[c] = emax_q[index];
    assign head_exponent[c] = exponent_q[index];
    assign head_half[c] = half_q[index];
  end

  for (genvar i = 0; i < NumOcc; i++) begin : g_out
    assign ending[i] = st_q[i] == OccEnding;
    assign end_status[i] = status_q[i];
    assign occ_emax[i] = (got_q[i] != '0) ? emax_q[i] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) corr_busy <= '0;
    else for (int c = 0; c < NumCells; c++) corr_busy[c] <= |q_valid_d[c];
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_owed_cell
    assign owed[c] = owed_q[c*NumSlots+:NumSlots] != '0;
  end

endmodule
