module ykp_sched_chk
  import ykp_pkg::*;
#(
    localparam int unsigned NumOcc  = NumCells * NumSlots,
    localparam int unsigned CreditW = 7
) (
    input logic clk,
    input logic rst_n,

    input logic cap_valid,
    input logic cap_ready,
    input cap_evt_t cap_evt,
    input logic fft_valid,
    input logic fft_ready,
    input fft_done_t fft_done,

    input logic  item_valid,
    input logic  item_ready,
    input item_t item,
    input logic  kill,
    input cell_t kill_cell,
    input slot_t kill_slot,

    input logic  buf_free,
    input cell_t buf_cell,
    input logic  buf_index,
    input logic  slot_free,
    input cell_t slot_cell,
    input slot_t slot_index,

    input half_state_e [NumCells-1:0][NumHalves-1:0] half_state,
    input logic sched_free,
    input cell_t sched_free_cell,
    input half_t sched_free_half,

    input logic [NumCells-1:0] expired,

    input logic decide,
    input logic [NumCells-1:0] eligible,
    input logic [NumCells-1:0] waiting,
    input logic [NumCells-1:0] short_item,
    input logic [NumCells-1:0][CreditW-1:0] credit,
    input logic [NumCells-1:0][WeightW-1:0] weight,
    input logic replenish,
    input logic [NumCells-1:0][NumPdpBufs-1:0] buf_busy,
    input logic [NumCells-1:0][NumPdpBufs-1:0] buf_open,
    input slot_t [NumCells-1:0][NumPdpBufs-1:0] buf_owner,
    input logic [NumCells-1:0] gen_grant,
    input logic [NumCells-1:0] gen_first,
    input logic [NumCells-1:0] buf_pick,
    input logic [NumCells-1:0][1:0] queue_valid,
    input slot_t [NumCells-1:0][1:0] queue_slot,
    input logic ev_fft,
    input logic cap_held,
    input logic [NumOcc-1:0][2:0] occ_state,
    input logic [NumOcc-1:0][1:0] occ_owed,
    input logic [NumOcc-1:0][1:0] occ_owed_set,
    input logic [NumOcc-1:0][1:0] occ_got,
    input logic [NumOcc-1:0][1:0] occ_own,
    input half_t [NumOcc-1:0][1:0] occ_half,
    input logic [NumCells-1:0][NumHalves-1:0] free_pend,
    input logic [CellW+SlotW-1:0] ev_fft_index,
    input logic ev_fft_rep,
    input half_t ev_fft_half
);

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateOpen = 3'd1;
  localparam logic [2:0] StateWait = 3'd2;
  localparam int unsigned CreditMax = 15 * CostLong + CostLong - 1;
  localparam int unsigned WaitMax = 120;
  localparam int unsigned WaitW = 8;
  localparam int unsigned JoinW = 2;

  logic item_accept;
  logic [CellW+SlotW-1:0] item_index;
  assign item_accept = item_valid && item_ready;
  assign item_index  = {item.cell_id, item.slot};

  // input handshakes
  ap_cap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid && !cap_ready |=> cap_valid && $stable(
      cap_evt
  ));

  ap_fft_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_valid && !fft_ready |=> fft_valid && $stable(
      fft_done
  ));

  ap_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !cap_ready && !fft_ready);

  // a capture event waits only behind a transform result already taken
  logic run_q;

  always_ff @(posedge clk) run_q <= rst_n;

  ap_cap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && run_q && !cap_ready |-> cap_held && ev_fft);

  // item handshake
  ap_item_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && !item_ready |=> item_valid && $stable(
      item
  ));

  ap_item_reset :
  assert property (@(posedge clk) !rst_n |-> !item_valid);

  ap_kill_reset :
  assert property (@(posedge clk) !rst_n |=> !kill);

  // kill never overtakes an item of its own occasion
  ap_kill_after_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill |-> !(item_valid && item.kind == ItemIfft && item_index == {kill_cell, kill_slot}));

  // one end token per occasion, and no item after it or after a kill
  logic [NumOcc-1:0] token_seen_q;
  logic [NumOcc-1:0] killed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_seen_q <= '0;
      killed_q <= '0;
    end else begin
      if (item_accept && item.kind == ItemEnd) token_seen_q[item_index] <= 1'b1;
      if (kill) killed_q[{kill_cell, kill_slot}] <= 1'b1;
      if (slot_free) begin
        token_seen_q[{slot_cell, slot_index}] <= 1'b0;
        killed_q[{slot_cell, slot_index}] <= 1'b0;
      end
    end
  end

  ap_one_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_accept && item.kind == ItemEnd |-> !token_seen_q[item_index]);

  ap_no_item_after_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_accept && item.kind == ItemIfft |-> !token_seen_q[item_index] && !killed_q[item_index]);

  ap_slot_free_after_token :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free |-> token_seen_q[{
    slot_cell, slot_index
  }]);

  ap_expired_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      expired != '0 |-> item_valid && item.kind == ItemEnd && item.status == StatusExpired);

  // items
  ap_item_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_valid && item.kind == ItemIfft |-> !(item.short_seq && item.rep));

  // half release
  ap_free_correlate :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_free |-> half_state[sched_free_cell][sched_free_half] == HalfCorrelate);

  // a free leaves a register one cycle after its half was picked from the pending set
  logic [NumCells-1:0][NumHalves-1:0] free_pend_last_q;

  always_ff @(posedge clk) free_pend_last_q <= free_pend;

  ap_free_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_free |-> free_pend_last_q[sched_free_cell][sched_free_half]);

  // round membership, rebuilt from eligibility
  logic [NumCells-1:0] in_round_q;
  logic [NumCells-1:0] joining;
  logic restart;

  assign joining = eligible & ~in_round_q;
  assign restart = joining != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) in_round_q <= '0;
    else if (decide) in_round_q <= eligible | (waiting & in_round_q);
  end

  ap_eligible_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible & waiting) == '0);

  // deficit bound, kept credit, and the waits of an eligible and of a joining cell
  for (genvar c = 0; c < NumCells; c++) begin : g_credit
    logic [CreditW-1:0] quantum;
    logic [CreditW-1:0] credit_now;
    logic can_pay;
    logic other_grant;
    logic [CreditW-1:0] last_quantum_q;
    logic [WaitW-1:0] wait_q;
    logic join_open_q;
    logic [JoinW-1:0] join_others_q;
    logic [WeightW-1:0] weight_used;

    assign weight_used = (weight[c] == '0) ? WeightW'(1) : weight[c];
    assign quantum = CreditW'(weight_used) * CreditW'(CostLong);
    assign credit_now = (restart && (eligible[c] || waiting[c])) ? quantum : credit[c];
    assign can_pay = credit_now >= (short_item[c] ? CreditW'(CostShort) : CreditW'(CostLong));
    assign other_grant = gen_grant[1-c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_quantum_q <= '0;
        wait_q <= '0;
        join_open_q <= 1'b0;
        join_others_q <= '0;
      end else if (decide) begin
        if ((eligible[c] || waiting[c]) && (restart || replenish && !can_pay))
          last_quantum_q <= quantum;
        if (!eligible[c] || gen_grant[c]) wait_q <= '0;
        else wait_q <= wait_q + WaitW'(1);
        if (!eligible[c] || gen_grant[c]) begin
          join_open_q   <= 1'b0;
          join_others_q <= '0;
        end else if (joining[c]) begin
          join_open_q   <= 1'b1;
          join_others_q <= JoinW'(other_grant);
        end else if (join_open_q && other_grant && join_others_q != '1) begin
          join_others_q <= join_others_q + JoinW'(1);
        end
      end
    end

    ap_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) credit[c] <= CreditW'(CreditMax));

    ap_credit_quantum :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit[c] <= last_quantum_q + CreditW'(CostLong - 1));

    ap_credit_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide && !eligible[c] && !waiting[c] |=> credit[c] == '0);

    ap_credit_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide && waiting[c] && !restart && !(replenish && !can_pay) |=> credit[c] == $past(
        credit[c]
    ));

    ap_grant_credit :
    assert property (@(posedge clk) disable iff (!rst_n) gen_grant[c] |-> can_pay);

    ap_eligible_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WaitW'(WaitMax));

    // a joining cell waits for at most one item of the other cell
    ap_join_wait :
    assert property (@(posedge clk) disable iff (!rst_n) join_others_q <= JoinW'(1));

    ap_grant_pays :
    assert property (@(posedge clk) disable iff (!rst_n) gen_grant[c] |-> eligible[c] && decide);

    ap_buffer_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        gen_grant[c] && gen_first[c] |-> !buf_busy[c][buf_pick[c]]);

    ap_queue_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[c][1] |-> queue_valid[c][0] && queue_slot[c][0] != queue_slot[c][1]);
  end

  // environment: buffers and transforms come back once
  ap_buf_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) buf_free |-> buf_busy[buf_cell][buf_index]);

  ap_buf_free_done :
  assert property (@(posedge clk) disable iff (!rst_n) buf_free |-> !buf_open[buf_cell][buf_index]);

  // every root of an occasion has returned its buffer when the detector returns the slot
  for (genvar b = 0; b < NumPdpBufs; b++) begin : g_buf_slot
    ap_buf_before_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_free |-> !(buf_busy[slot_cell][b] && buf_owner[slot_cell][b] == slot_index)
        || (buf_free && buf_cell == slot_cell && buf_index == b[0]));
  end

  // a transform belongs to a live capture or is owed by an ended one
  ap_fft_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_fft |-> occ_owed[ev_fft_index][ev_fft_rep] || occ_state[ev_fft_index] == StateIdle
      || occ_state[ev_fft_index] == StateOpen || occ_state[ev_fft_index] == StateWait);

  ap_fft_half_transformed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_fft |-> half_state[ev_fft_index[CellW+SlotW-1-:CellW]][ev_fft_half] != HalfFree
      && half_state[ev_fft_index[CellW+SlotW-1-:CellW]][ev_fft_half] != HalfTransform);

  // halves of the occasion records
  for (genvar i = 0; i < NumOcc; i++) begin : g_occ
    ap_owed_once :
    assert property (@(posedge clk) disable iff (!rst_n) (occ_owed_set[i] & occ_owed[i]) == '0);

    ap_idle_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        occ_state[i] == StateIdle |-> occ_got[i] == '0 && occ_own[i] == '0);

    for (genvar p = 0; p < 2; p++) begin : g_rep
      // a reclaimed half is in capture until its event removes it from the record
      ap_owned_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          occ_own[i][p] |-> half_state[i/NumSlots][occ_half[i][p]] == HalfCorrelate
          || half_state[i/NumSlots][occ_half[i][p]] == HalfCapture);

      ap_pending_not_owned :
      assert property (@(posedge clk) disable iff (!rst_n)
          occ_own[i][p] |-> !free_pend[i/NumSlots][occ_half[i][p]]);
    end
  end

endmodule

bind ykp_sched ykp_sched_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cap_valid      (cap_evt.valid),
    .cap_ready      (cap_evt.ready),
    .cap_evt        (cap_evt.evt),
    .fft_valid      (fft_done.valid),
    .fft_ready      (fft_done.ready),
    .fft_done       (fft_done.done),
    .item_valid     (item.valid),
    .item_ready     (item.ready),
    .item           (item.item),
    .kill           (item.kill),
    .kill_cell      (item.kill_cell),
    .kill_slot      (item.kill_slot),
    .buf_free       (recycle.buf_free),
    .buf_cell       (recycle.buf_cell),
    .buf_index      (recycle.buf_index),
    .slot_free      (recycle.slot_free),
    .slot_cell      (recycle.slot_cell),
    .slot_index     (recycle.slot_index),
    .half_state     (half.state),
    .sched_free     (half.sched_free),
    .sched_free_cell(half.sched_free_cell),
    .sched_free_half(half.sched_free_half),
    .expired        (ctl.expired),
    .decide         (decide),
    .eligible       (eligible),
    .waiting        (waiting),
    .short_item     (short_item),
    .credit         (credit),
    .weight         (weight_q),
    .replenish      (replenish),
    .buf_busy       (buf_busy_q),
    .buf_open       (buf_open_q),
    .buf_owner      (buf_owner_q),
    .gen_grant      (gen_grant),
    .gen_first      ({cand_item[1].first, cand_item[0].first}),
    .buf_pick       (buf_pick),
    .queue_valid    (u_occ.q_valid_q),
    .queue_slot     (u_occ.q_slot_q),
    .ev_fft         (u_occ.ev_fft_q),
    .cap_held       (u_occ.cap_held_q),
    .occ_state      (u_occ.st_q),
    .occ_owed       (u_occ.owed_q),
    .occ_owed_set   (u_occ.owed_set),
    .occ_got        (u_occ.got_q),
    .occ_own        (u_occ.own_q),
    .occ_half       (u_occ.half_q),
    .free_pend      (u_occ.free_pend_q),
    .ev_fft_index   (u_occ.ev_fft_index),
    .ev_fft_rep     (u_occ.ev_fft_done_q.rep),
    .ev_fft_half    (u_occ.ev_fft_done_q.half)
);
