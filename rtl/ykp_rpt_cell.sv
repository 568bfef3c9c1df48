module ykp_rpt_cell
  import ykp_pkg::*;
#(
    parameter cell_t Cell = '0,
    parameter int unsigned Depth = 8,
    parameter int unsigned MaxOutstanding = 4
) (
    input logic clk,
    input logic rst_n,

    // records of this cell, the detector's first
    input logic [1:0] in_valid,
    input record_t [1:0] in_rec,

    // ring registers
    input logic [ AxiAddrW-1:0] ring_base,
    input logic [RingLog2W-1:0] ring_log2,
    input logic [ RingIdxW-1:0] rd_index,

    // head record for the writer
    output logic head_valid,
    output logic [RecordBeats-1:0][AxiDataW-1:0] head_beats,
    output logic [AxiAddrW-1:0] head_addr,
    input logic pop,

    // write responses
    input logic resp_valid,
    input logic resp_ok,

    output logic [RingIdxW-1:0] wr_index,
    output logic written,
    output logic dropped,
    output logic axi_error,
    output logic pending,
    output logic drop_busy
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned LevelW = PtrW + 1;
  localparam int unsigned IndexBitsW = RingLog2Max;
  localparam int unsigned RecordShift = $clog2(RecordBytes);
  localparam int unsigned BaseW = AxiAddrW - RecordShift;

  // ring occupancy, counting records accepted and not yet answered
  logic [RingIdxW-1:0] accept_index_q;
  logic [RingIdxW-1:0] issue_index_q;
  logic [RingIdxW-1:0] ring_used;
  logic [RingLog2W-1:0] log2_clamped;
  logic [RingIdxW-1:0] ring_mask;
  logic ring_room_one;
  logic ring_room_two;

  assign log2_clamped = (ring_log2 > RingLog2W'(RingLog2Max)) ? RingLog2W'(RingLog2Max) : ring_log2;
  assign ring_mask = ~({RingIdxW{1'b1}} << log2_clamped);
  assign ring_used = accept_index_q - rd_index;
  assign ring_room_one = (ring_used & ~ring_mask) == '0;
  assign ring_room_two = ring_room_one && (ring_used & ring_mask) != ring_mask;

  // queue
  logic [Depth-1:0][RecordBeats-1:0][AxiDataW-1:0] queue_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] count_q;
  logic queue_room_one;
  logic queue_room_two;

  assign queue_room_one = count_q < LevelW'(Depth);
  assign queue_room_two = count_q < LevelW'(Depth - 1);

  // intake of up to two records
  logic first_valid;
  logic second_valid;
  record_t first_rec;
  record_t second_rec;
  logic accept_first;
  logic accept_second;
  logic [1:0] drop_count;
  logic [1:0] accept_count;
  logic overflow_q;
  logic [SeqW-1:0] seq_q;
  logic [RecordBeats-1:0][AxiDataW-1:0] first_beats;
  logic [RecordBeats-1:0][AxiDataW-1:0] second_beats;

  assign first_valid = in_valid != '0;
  assign second_valid = in_valid == '1;
  assign first_rec = in_valid[0] ? in_rec[0] : in_rec[1];
  assign second_rec = in_rec[1];

  assign accept_first = first_valid && ring_room_one && queue_room_one;
  assign accept_second = second_valid && accept_first && ring_room_two && queue_room_two;
  assign accept_count = 2'(accept_first) + 2'(accept_second);
  assign drop_count = 2'(first_valid && !accept_first) + 2'(second_valid && !accept_second);

  function automatic logic [AxiDataW-1:0] word_zero(rec_type_e rec_type, logic [TagW-1:0] tag,
                                                    subframe_t subframe, logic overflow,
                                                    logic [SeqW-1:0] number);
    logic [AxiDataW-1:0] word;
    word = '0;
    word[7:0] = rec_type;
    word[8] = overflow;
    word[9] = Cell;
    word[31:16] = number;
    word[47:32] = subframe;
    word[55:48] = tag;
    return word;
  endfunction

  assign first_beats = {
    first_rec.payload,
    word_zero(first_rec.rec_type, first_rec.tag, first_rec.subframe, overflow_q, seq_q)
  };
  assign second_beats = {
    second_rec.payload,
    word_zero(second_rec.rec_type, second_rec.tag, second_rec.subframe, 1'b0, seq_q + SeqW'(1))
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= '0;
      overflow_q <= 1'b0;
      accept_index_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      seq_q <= seq_q + SeqW'(first_valid) + SeqW'(second_valid);
      if (drop_count != '0) overflow_q <= 1'b1;
      else if (accept_first) overflow_q <= 1'b0;
      accept_index_q <= accept_index_q + RingIdxW'(accept_count);
      wr_ptr_q <= wr_ptr_q + PtrW'(accept_count);
      if (pop) rd_ptr_q <= rd_ptr_q + PtrW'(1);
      count_q <= count_q + LevelW'(accept_count) - LevelW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) queue_q[wr_ptr_q] <= first_beats;
    if (accept_second) queue_q[wr_ptr_q+PtrW'(1)] <= second_beats;
  end

  // drop pulses, at most one behind
  logic drop_pend_q;
  logic [1:0] drop_total;
  assign drop_total = 2'(drop_pend_q) + drop_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pend_q <= 1'b0;
      dropped <= 1'b0;
    end else begin
      dropped <= drop_total != '0;
      drop_pend_q <= drop_total > 2'd1;
    end
  end

  assign drop_busy = drop_pend_q;

  // head and its ring address
  logic [RingIdxW-1:0] outstanding;
  logic [AxiAddrW-1:0] next_addr_q;
  logic [RingIdxW-1:0] wr_index_q;

  assign outstanding = issue_index_q - wr_index_q;
  assign head_valid  = count_q != '0 && outstanding < RingIdxW'(MaxOutstanding);
  assign head_beats  = queue_q[rd_ptr_q];
  assign head_addr   = next_addr_q;

  logic [IndexBitsW-1:0] ring_offset;
  assign ring_offset = issue_index_q[IndexBitsW-1:0] & ring_mask[IndexBitsW-1:0];

  always_ff @(posedge clk) begin
    next_addr_q <= {ring_base[AxiAddrW-1:RecordShift] + BaseW'(ring_offset), RecordShift'(0)};
  end

  // write responses, in order within the cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      wr_index_q <= '0;
      written <= 1'b0;
      axi_error <= 1'b0;
    end else begin
      if (pop) issue_index_q <= issue_index_q + RingIdxW'(1);
      if (resp_valid) wr_index_q <= wr_index_q + RingIdxW'(1);
      written   <= resp_valid && resp_ok;
      axi_error <= resp_valid && !resp_ok;
    end
  end

  assign wr_index = wr_index_q;
  assign pending  = in_valid != '0 || accept_index_q != wr_index_q || drop_pend_q;

  logic unused_base;
  assign unused_base = ^{ring_base[RecordShift-1:0], ring_mask[RingIdxW-1:IndexBitsW]};

endmodule
