module ykp_cell_ctrl_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [2:0] state_q,
    input logic [NumSlots-1:0] in_use_q,
    input slot_t host_slot_q,
    input logic [4:0] beat_q,
    input logic [RingIdxW-1:0] cons_q,

    input logic aborting,
    input logic slot_free,
    input slot_t slot_free_index,
    input logic beat_valid,
    input logic beat_last,
    input logic read_pending,
    input logic fetch_req,
    input logic arm_valid,
    input occ_cfg_t arm_cfg,
    input occ_cfg_t [NumSlots-1:0] cfg,

    input logic [ AxiAddrW-1:8] dring_base,
    input logic [RingLog2W-1:0] dring_log2,
    input logic [ AxiAddrW-1:0] fetch_addr,

    input logic    rec_valid,
    input logic    rec_ack,
    input record_t rec
);

  // encodings of the fetch states
  localparam logic [2:0] FetchIdle = 3'd0;
  localparam logic [2:0] FetchIssue = 3'd1;
  localparam logic [2:0] FetchData = 3'd2;
  localparam logic [2:0] FetchError = 3'd5;

  logic host_owned;

  assign host_owned = state_q != FetchIdle;

  ap_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q <= FetchError);

  // slots
  ap_host_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_owned |-> in_use_q[host_slot_q]);

  ap_release_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free |-> in_use_q[slot_free_index] && !(host_owned && host_slot_q == slot_free_index));

  // descriptor burst
  ap_data_pending :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == FetchData |-> read_pending);

  ap_beat_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> state_q == FetchData);

  ap_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_last == (beat_q == 5'(DescBeats - 1)));

  ap_request_state :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req |-> state_q == FetchIssue);

  ap_cons_step :
  assert property (@(posedge clk) disable iff (!rst_n) cons_q == $past(
      cons_q
  ) || cons_q == $past(
      cons_q
  ) + 1'b1);

  // arming and records
  ap_arm_not_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> !aborting);
  ap_arm_cfg_current :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> arm_cfg == cfg[host_slot_q]);

  ap_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ack |=> rec_valid && $stable(
      rec
  ));

  // the registered entry address matches the ring registers, which stay still during a fetch
  logic [RingIdxW-1:0] index;
  logic [AxiAddrW-9:0] entry;
  assign index = cons_q & ~({RingIdxW{1'b1}} << dring_log2);
  assign entry = dring_base + (AxiAddrW - 8)'(index);

  ap_fetch_addr :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req && $stable(
      dring_base
  ) && $stable(
      dring_log2
  ) |-> fetch_addr == {entry, 8'd0});

endmodule

bind ykp_cell_ctrl ykp_cell_ctrl_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state_q(state_q),
    .in_use_q(in_use_q),
    .host_slot_q(host_slot_q),
    .beat_q(beat_q),
    .cons_q(cons_q),
    .aborting(aborting),
    .slot_free(slot_free),
    .slot_free_index(slot_free_index),
    .beat_valid(beat_valid),
    .beat_last(beat_last),
    .read_pending(read_pending),
    .fetch_req(fetch_req),
    .arm_valid(arm_valid),
    .arm_cfg(arm_cfg),
    .cfg(cfg),
    .dring_base(dring_base),
    .dring_log2(dring_log2),
    .fetch_addr(fetch_addr),
    .rec_valid(rec_valid),
    .rec_ack(rec_ack),
    .rec(rec)
);
