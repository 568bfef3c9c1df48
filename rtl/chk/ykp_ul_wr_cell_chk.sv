module ykp_ul_wr_cell_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned QueueRecords = 8,
    parameter int unsigned RecordWrites = 8,
    localparam int unsigned Slots = QueueRecords + RecordWrites,
    localparam int unsigned PtrW = $clog2(Slots) + 1,
    localparam int unsigned QueueCountW = $clog2(QueueRecords + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic produce,
    input logic produce_keep,
    input logic [SeqW-1:0] seq_q,
    input logic rec_issue,
    input logic [RingIdxW-1:0] wr_slot_q,
    input logic b_record,
    input logic record_ok,
    input logic rewind_q,
    input logic [RingIdxW-1:0] rring_wr_q,
    input logic [QueueCountW:0] rec_pending_q,
    input logic [QueueCountW-1:0] queue_count_q,
    input logic [PtrW-1:0] head_q,
    input logic [PtrW-1:0] issue_q,
    input logic [PtrW-1:0] front_q,
    input logic [PtrW-1:0] tail_q
);

  localparam int unsigned RingPtrW = $clog2(RecordWrites);
  localparam int unsigned RingCountW = $clog2(RecordWrites + 1);

  // every record produced takes the next sequence number, dropped or not
  ap_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) produce |=> seq_q == $past(
      seq_q
  ) + SeqW'(1));

  ap_seq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !produce |=> $stable(seq_q));

  // record storage
  ap_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= QueueCountW'(QueueRecords));

  ap_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_pending_q <= (QueueCountW + 1)'(RecordWrites));

  ap_issue_window :
  assert property (@(posedge clk) disable iff (!rst_n) issue_q - head_q <= PtrW'(RecordWrites));

  ap_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_q - head_q <= tail_q - head_q && front_q - head_q <= tail_q - head_q);

  ap_storage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q - head_q <= PtrW'(Slots));

  ap_no_issue_in_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_q |-> !rec_issue);

  // the write index moves one slot at a time, onto a slot whose write was just answered OKAY
  logic [RecordWrites-1:0][RingIdxW-1:0] slot_q;
  logic [RingPtrW-1:0] slot_wr_q;
  logic [RingPtrW-1:0] slot_rd_q;
  logic [RingCountW-1:0] slot_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
      slot_wr_q <= '0;
      slot_rd_q <= '0;
      slot_count_q <= '0;
    end else begin
      if (rec_issue) begin
        slot_q[slot_wr_q] <= wr_slot_q;
        slot_wr_q <= slot_wr_q + RingPtrW'(1);
      end
      if (b_record) slot_rd_q <= slot_rd_q + RingPtrW'(1);
      slot_count_q <= slot_count_q + RingCountW'(rec_issue) - RingCountW'(b_record);
    end
  end

  ap_written_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_ok && !rewind_q |-> slot_count_q != '0 && slot_q[slot_rd_q] == rring_wr_q);

  ap_wr_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_ok && !rewind_q |=> rring_wr_q == $past(
      rring_wr_q
  ) + RingIdxW'(1));

  ap_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_ok && !rewind_q) |=> $stable(
      rring_wr_q
  ));

  ap_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_record |-> slot_count_q != '0);

  logic unused_keep;
  assign unused_keep = produce_keep;

endmodule

bind ykp_ul_wr_cell ykp_ul_wr_cell_chk #(
    .QueueRecords(QueueRecords),
    .RecordWrites(RecordWrites)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .produce      (produce),
    .produce_keep (produce_keep),
    .seq_q        (seq_q),
    .rec_issue    (rec_issue),
    .wr_slot_q    (wr_slot_q),
    .b_record     (b_record),
    .record_ok    (record_ok),
    .rewind_q     (rewind_q),
    .rring_wr_q   (rring_wr_q),
    .rec_pending_q(rec_pending_q),
    .queue_count_q(queue_count_q),
    .head_q       (head_q),
    .issue_q      (issue_q),
    .front_q      (front_q),
    .tail_q       (tail_q)
);
