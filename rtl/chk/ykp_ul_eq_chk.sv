module ykp_ul_eq_chk
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.eq item,
    ykp_ul_beat_if.dst data,
    ykp_ul_weight_if.eq weight,
    ykp_ul_slope_if.eq slope,
    ykp_ul_out_if.eq out,
    ykp_ul_ctl_if.eq ctl,
    input logic take,
    input logic item_done,
    input logic weight_take,
    input logic witem_end,
    input logic [1:0] wr_slot_q,
    input logic [1:0] rd_slot_q,
    input logic [2:0] slot_full_q,
    input logic [1:0] weight_sel_q,
    input logic [5:0] group_q,
    input logic [5:0] wgroup_q,
    input item_t head
);

  localparam int unsigned Slots = 3;

  logic [CellW-1:0] head_cell;
  logic unused_head;

  assign head_cell   = head.cell_id;
  assign unused_head = ^head;

  // position inside an output burst
  logic in_burst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_burst_q <= 1'b0;
    else if (out.valid && out.ready) in_burst_q <= !out.last;
  end

  default clocking @(posedge clk);
  endclocking

  // nothing moves in reset
  a_reset_ready :
  assert property (!rst_n |-> !data.ready && !weight.ready && !slope.ready && !item.eq_ready);
  a_reset_out :
  assert property (!rst_n |-> !out.valid);

  // output bursts hold until taken and are framed by first and last
  a_out_stable :
  assert property (disable iff (!rst_n) out.valid && !out.ready |=> out.valid && $stable(
      out.data
  ) && $stable(
      out.addr
  ) && $stable(
      out.first
  ) && $stable(
      out.last
  ) && $stable(
      out.item_last
  ) && $stable(
      out.cell_id
  ));
  a_out_first :
  assert property (disable iff (!rst_n) out.valid |-> out.first == !in_burst_q);
  a_out_item_last :
  assert property (disable iff (!rst_n) out.valid && out.item_last |-> out.last);

  // the weight buffer is never overrun and data reads only weights already written
  a_weight_place_free :
  assert property (disable iff (!rst_n) weight_take |-> !slot_full_q[wr_slot_q]);
  a_slot_in_range :
  assert property (disable iff (!rst_n) wr_slot_q < 2'(Slots) && rd_slot_q < 2'(Slots));
  a_data_chunk_ready :
  assert property (disable iff (!rst_n) take |-> slot_full_q[rd_slot_q] || (weight_sel_q == '0 &&
      wr_slot_q == rd_slot_q && group_q < wgroup_q));

  // beats belong to the item in work and end with it
  a_data_cell :
  assert property (disable iff (!rst_n) take |-> data.cell_id == head_cell);
  a_data_last :
  assert property (disable iff (!rst_n) take |-> data.last == item_done);
  a_weight_last :
  assert property (disable iff (!rst_n) weight_take |-> weight.last == witem_end);

endmodule

bind ykp_ul_eq ykp_ul_eq_chk u_chk (.*);
