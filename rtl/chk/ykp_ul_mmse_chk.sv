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
  localparam int unsigned WaitCountW = 9;

  logic chan_take;
  logic weight_move;
  logic any_abort;

  assign chan_take   = chan.valid && chan.ready && !ctl.abort[chan.cell_id];
  assign weight_move = weight.valid && weight.ready;
  assign any_abort   = ctl.abort != '0;

  // groups taken and not yet presented, and the cycles the oldest has waited
  logic [1:0] pending_q;
  logic [WaitCountW-1:0] wait_q;
  logic weight_seen_q;
  logic in_item_q;
  logic [1:0] items_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n || any_abort) begin
      pending_q <= '0;
      wait_q <= '0;
      weight_seen_q <= 1'b0;
      in_item_q <= 1'b0;
      items_done_q <= '0;
    end else begin
      pending_q <= pending_q + 2'(chan_take) - 2'(weight_move);
      if (weight.valid && !weight_seen_q) begin
        weight_seen_q <= 1'b1;
        wait_q <= '0;
      end else if (pending_q != '0 && !weight_seen_q) begin
        wait_q <= wait_q + 1'b1;
      end
      if (weight_move) begin
        weight_seen_q <= 1'b0;
        in_item_q <= !weight.last;
      end
      items_done_q <= items_done_q + 2'(weight_move && weight.last) - 2'(gain.valid && gain.ready);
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
  assert property (disable iff (!rst_n || any_abort) weight_move |-> pending_q != '0 || chan_take);
  a_latency :
  assert property (disable iff (!rst_n || any_abort) wait_q <= WaitCountW'(LatencyLimit));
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
