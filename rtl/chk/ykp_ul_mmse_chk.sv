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
  logic gain_move;

  assign chan_take   = chan.valid && chan.ready && !ctl.abort[chan.cell_id];
  assign weight_move = weight.valid && weight.ready;
  assign gain_move   = gain.valid && gain.ready;

  // per cell, the accept times of the groups not yet presented, oldest first
  logic [StampW-1:0] now_q;
  logic [StampW-1:0] stamp_q[NumCells][Slots];
  logic [NumCells-1:0][SlotW-1:0] stamp_head_q;
  logic [NumCells-1:0][SlotW-1:0] stamp_tail_q;
  logic [NumCells-1:0][SlotW:0] pending_q;
  logic [NumCells-1:0] weight_seen_q;
  logic [NumCells-1:0] in_item_q;
  logic [NumCells-1:0][3:0] items_done_q;
  logic [NumCells-1:0] late;

  always_ff @(posedge clk) begin
    if (!rst_n) now_q <= '0;
    else now_q <= now_q + 1'b1;
    if (chan_take) stamp_q[chan.cell_id][stamp_tail_q[chan.cell_id]] <= now_q;
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      late[c] = pending_q[c] != '0 && !weight_seen_q[c] &&
          !(weight.valid && weight.cell_id == cell_t'(c)) &&
          now_q - stamp_q[c][stamp_head_q[c]] >= StampW'(LatencyLimit);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (!rst_n || ctl.abort[c]) begin
        stamp_head_q[c] <= '0;
        stamp_tail_q[c] <= '0;
        pending_q[c] <= '0;
        weight_seen_q[c] <= 1'b0;
        in_item_q[c] <= 1'b0;
        items_done_q[c] <= '0;
      end else begin
        logic take_c;
        logic move_c;
        take_c = chan_take && chan.cell_id == cell_t'(c);
        move_c = weight_move && weight.cell_id == cell_t'(c);
        pending_q[c] <= pending_q[c] + (SlotW + 1)'(take_c) - (SlotW + 1)'(move_c);
        if (take_c) stamp_tail_q[c] <= stamp_tail_q[c] + 1'b1;
        if (weight.valid && weight.cell_id == cell_t'(c)) weight_seen_q[c] <= 1'b1;
        if (move_c) begin
          stamp_head_q[c] <= stamp_head_q[c] + 1'b1;
          weight_seen_q[c] <= 1'b0;
          in_item_q[c] <= !weight.last;
        end
        items_done_q[c] <= items_done_q[c] + 4'(move_c && weight.last) -
            4'(gain_move && gain.cell_id == cell_t'(c));
      end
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
  assert property (disable iff (!rst_n)
      weight_move && !ctl.abort[weight.cell_id] |-> pending_q[weight.cell_id] != '0);
  a_latency :
  assert property (disable iff (!rst_n) late == '0);
  a_pending_bound :
  assert property (disable iff (!rst_n)
      pending_q[0] < (SlotW + 1)'(Slots) && pending_q[1] < (SlotW + 1)'(Slots));
  a_weight_first :
  assert property (disable iff (!rst_n)
      weight_move && !ctl.abort[weight.cell_id] |-> weight.first == !in_item_q[weight.cell_id]);
  a_gain_after_last :
  assert property (disable iff (!rst_n)
      gain_move && !ctl.abort[gain.cell_id] |-> items_done_q[gain.cell_id] != '0 ||
      (weight_move && weight.last && weight.cell_id == gain.cell_id));
  a_gain_range :
  assert property (disable iff (!rst_n) gain.valid |-> gain.gain[0] <= GainW'(32768) &&
      gain.gain[1] <= GainW'(32768) && gain.gain[2] <= GainW'(32768) && gain.gain[3] <= GainW'(32768));

endmodule

bind ykp_ul_mmse ykp_ul_mmse_chk u_chk (.*);
