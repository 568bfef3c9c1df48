module ykp_ul_mmse_chk
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.mmse item,
    ykp_ul_chan_if.mmse chan,
    ykp_ul_weight_if.mmse weight,
    ykp_ul_gain_if.mmse gain,
    ykp_ul_ctl_if.mmse ctl
);

  localparam int unsigned LatencyLimit = 200;
  localparam int unsigned Slots = 16;
  localparam int unsigned SlotW = 4;
  localparam int unsigned StampW = 32;

  logic chan_take;
  logic weight_move;
  logic any_abort;

  assign chan_take   = chan.valid && chan.ready && !ctl.abort[chan.cell_id];
  assign weight_move = weight.valid && weight.ready;
  assign any_abort   = ctl.abort != '0;

  // accept times of the groups not yet presented, oldest first
  logic [StampW-1:0] now_q;
  logic [StampW-1:0] stamp_q[Slots];
  logic [SlotW-1:0] stamp_head_q;
  logic [SlotW-1:0] stamp_tail_q;
  logic [SlotW:0] pending_q;
  logic weight_seen_q;
  logic in_item_q;
  logic [3:0] items_done_q;
  logic [StampW-1:0] waited;

  assign waited = now_q - stamp_q[stamp_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
    if (chan_take) stamp_q[stamp_tail_q] <= now_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || any_abort) begin
      stamp_head_q <= '0;
      stamp_tail_q <= '0;
      pending_q <= '0;
      weight_seen_q <= 1'b0;
      in_item_q <= 1'b0;
      items_done_q <= '0;
    end else begin
      pending_q <= pending_q + (SlotW + 1)'(chan_take) - (SlotW + 1)'(weight_move);
      if (chan_take) stamp_tail_q <= stamp_tail_q + 1'b1;
      if (weight.valid) weight_seen_q <= 1'b1;
      if (weight_move) begin
        stamp_head_q <= stamp_head_q + 1'b1;
        weight_seen_q <= 1'b0;
        in_item_q <= !weight.last;
      end
      items_done_q <= items_done_q + 4'(weight_move && weight.last) - 4'(gain.valid && gain.ready);
    end
  end

  default clocking @(posedge clk);
  endclocking

  // nothing moves in reset
  a_reset_chan_ready :
  assert property (!rst_n |-> !chan.ready && !item.mmse_ready);
  a_reset_outputs :
  assert property (!rst_n |-> !weight.valid && !gain.valid);

  // outputs hold until taken
  a_weight_stable :
  assert property (disable iff (!rst_n)
      weight.valid && !weight.ready && !ctl.abort[weight.cell_id] |=>
      weight.valid && $stable(
      weight.weight
  ) && $stable(
      weight.exponent
  ) && $stable(
      weight.first
  ) && $stable(
      weight.last
  ) && $stable(
      weight.cell_id
  ));
  a_gain_stable :
  assert property (disable iff (!rst_n)
      gain.valid && !gain.ready && !ctl.abort[gain.cell_id] |=>
      gain.valid && $stable(
      gain.gain
  ) && $stable(
      gain.cell_id
  ));

  // one weight beat per group, in item order, within the latency bound
  a_no_weight_without_group :
  assert property (disable iff (!rst_n || any_abort) weight_move |-> pending_q != '0);
  a_latency :
  assert property (disable iff (!rst_n || any_abort)
      pending_q != '0 && !weight_seen_q && !weight.valid |-> waited < StampW'(LatencyLimit));
  a_pending_bound :
  assert property (disable iff (!rst_n || any_abort) pending_q < (SlotW + 1)'(Slots));
  a_weight_first :
  assert property (disable iff (!rst_n || any_abort) weight_move |-> weight.first == !in_item_q);
  a_gain_after_last :
  assert property (disable iff (!rst_n || any_abort)
      gain.valid && gain.ready |-> items_done_q != '0 || (weight_move && weight.last));
  a_gain_range :
  assert property (disable iff (!rst_n) gain.valid |-> gain.gain[0] <= GainW'(32768) &&
      gain.gain[1] <= GainW'(32768) && gain.gain[2] <= GainW'(32768) && gain.gain[3] <= GainW'(32768));

endmodule

bind ykp_ul_mmse ykp_ul_mmse_chk u_chk (.*);
