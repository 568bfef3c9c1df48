module ykp_rpt_cell
  import ykp_pkg::*;
#(
    parameter cell_t Cell = '0,
    parameter int unsigned RamDepth = 64,
    parameter int unsigned OutDepth = 2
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
    output logic drop_busy,
    output logic stage_busy
);

  localparam int unsigned Depth = RamDepth + OutDepth;
  localparam int unsigned LevelW = $clog2(Depth + 1);
  localparam int unsigned RamPtrW = $clog2(RamDepth);
  localparam int unsigned RamLevelW = RamPtrW + 1;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned OutLevelW = OutPtrW + 1;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned StageLevelW = $clog2(StageDepth + 1);
  localparam int unsigned TypeW = 2;
  localparam int unsigned Word1W = 48;
  localparam int unsigned IndexBitsW = RingLog2Max;
  localparam int unsigned RecordShift = $clog2(RecordBytes);
  localparam int unsigned HighW = AxiAddrW - RecordShift - IndexBitsW;

  // ring occupancy, counting records accepted and not yet answered or lost. The occupancy is
  // registered, so a new read index reaches the full test in the second cycle after its write.
  logic [RingIdxW-1:0] accept_index_q;
  logic [RingIdxW-1:0] lost_index_q;
  logic [RingIdxW-1:0] used_base;
  logic [RingIdxW-1:0] used_q;
  logic [RingLog2W-1:0] log2_clamped;
  logic [RingIdxW-1:0] ring_mask;
  logic [RingIdxW-1:0] ring_mask_q;
  logic ring_room_one;
  logic ring_room_two;
  logic lost;

  assign log2_clamped = (ring_log2 > RingLog2W'(RingLog2Max)) ? RingLog2W'(RingLog2Max) : ring_log2;
  assign ring_mask = ~({RingIdxW{1'b1}} << log2_clamped);

  always_ff @(posedge clk) begin
    if (!rst_n) ring_mask_q <= '0;
    else ring_mask_q <= ring_mask;
  end

  assign ring_room_one = (used_q & ~ring_mask_q) == '0;
  assign ring_room_two = ring_room_one && (used_q & ring_mask_q) != ring_mask_q;

  // queue level, counting every kept record until its write is answered
  logic [LevelW-1:0] count_q;
  logic retire;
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
  logic overflow_clear;
  logic [SeqW-1:0] seq_q;

  // stored form of a record: word 0 fields, word 1 bits [47:0], words 2 and 3
  typedef struct packed {
    logic [TypeW-1:0] rec_type;
    logic [SeqW-1:0] seq;
    subframe_t subframe;
    logic [TagW-1:0] tag;
    logic [Word1W-1:0] word1;
    logic [AxiDataW-1:0] word2;
    logic [AxiDataW-1:0] word3;
  } stored_t;

  localparam int unsigned StoredW = $bits(stored_t);

  stored_t first_stored;
  stored_t second_stored;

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

  function automatic stored_t store(record_t rec, logic [SeqW-1:0] number);
    stored_t stored;
    stored.rec_type = rec.rec_type[TypeW-1:0];
    stored.seq = number;
    stored.subframe = rec.subframe;
    stored.tag = rec.tag;
    stored.word1 = rec.payload[0][Word1W-1:0];
    stored.word2 = rec.payload[1];
    stored.word3 = rec.payload[2];
    return stored;
  endfunction

  assign first_stored = store(first_rec, seq_q);
  assign second_stored = store(second_rec, seq_q + SeqW'(1));

  assign used_base = accept_index_q - lost_index_q - rd_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= '0;
      overflow_q <= 1'b0;
      accept_index_q <= '0;
      lost_index_q <= '0;
      used_q <= '0;
      count_q <= '0;
    end else begin
      seq_q <= seq_q + SeqW'(first_valid) + SeqW'(second_valid);
      if (drop_count != '0) overflow_q <= 1'b1;
      else if (overflow_clear) overflow_q <= 1'b0;
      accept_index_q <= accept_index_q + RingIdxW'(accept_count);
      lost_index_q <= lost_index_q + RingIdxW'(lost);
      used_q <= used_base + RingIdxW'(accept_count) - RingIdxW'(lost);
      count_q <= count_q + LevelW'(accept_count) - LevelW'(retire);
    end
  end

  // intake stage: up to two records in, one per cycle on to the memory
  stored_t [StageDepth-1:0] stage_q;
  logic [StageLevelW-1:0] stage_level_q;
  logic [StageLevelW-1:0] stage_kept;
  logic ram_write;

  assign ram_write  = stage_level_q != '0;
  assign stage_kept = stage_level_q - StageLevelW'(ram_write);
  // the host waits while a stage holds two records, so a stage never needs a third entry
  assign stage_busy = stage_level_q > StageLevelW'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) stage_level_q <= '0;
    else stage_level_q <= stage_kept + StageLevelW'(accept_count);
  end

  always_ff @(posedge clk) begin
    if (ram_write) stage_q[0] <= stage_q[1];
    if (stage_kept == '0) begin
      if (accept_first) stage_q[0] <= first_stored;
      if (accept_second) stage_q[1] <= second_stored;
    end else if (accept_first) begin
      stage_q[1] <= first_stored;
    end
  end

  // queue memory
  logic [RamPtrW-1:0] ram_wr_ptr_q;
  logic [RamPtrW-1:0] ram_rd_ptr_q;
  logic [RamLevelW-1:0] ram_level_q;
  logic ram_read;
  logic [StoredW-1:0] ram_rdata;

  ykp_ram_2p #(
      .Depth(RamDepth),
      .Width(StoredW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_wr_ptr_q),
      .wr_data(stage_q[0]),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_ptr_q),
      .rd_data(ram_rdata)
  );

  // reads run ahead into the output buffer, counting the two read cycles as taken entries
  logic [1:0] read_pipe_q;
  logic [OutLevelW-1:0] out_level_q;
  logic [OutLevelW:0] out_claimed;

  assign out_claimed = {1'b0, out_level_q} + (OutLevelW + 1)'(read_pipe_q[0]) +
      (OutLevelW + 1)'(read_pipe_q[1]);
  assign ram_read = ram_level_q != '0 && out_claimed < (OutLevelW + 1)'(OutDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_wr_ptr_q <= '0;
      ram_rd_ptr_q <= '0;
      ram_level_q  <= '0;
      read_pipe_q  <= '0;
    end else begin
      if (ram_write) ram_wr_ptr_q <= ram_wr_ptr_q + RamPtrW'(1);
      if (ram_read) ram_rd_ptr_q <= ram_rd_ptr_q + RamPtrW'(1);
      ram_level_q <= ram_level_q + RamLevelW'(ram_write) - RamLevelW'(ram_read);
      read_pipe_q <= {read_pipe_q[0], ram_read};
    end
  end

  // output buffer: entries stay until their write is answered
  stored_t [OutDepth-1:0] out_q;
  logic [OutPtrW-1:0] out_wr_ptr_q;
  logic [OutPtrW-1:0] out_rd_ptr_q;
  logic out_push;

  assign out_push = read_pipe_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      out_level_q  <= '0;
    end else begin
      if (out_push) out_wr_ptr_q <= out_wr_ptr_q + OutPtrW'(1);
      if (retire) out_rd_ptr_q <= out_rd_ptr_q + OutPtrW'(1);
      out_level_q <= out_level_q + OutLevelW'(out_push) - OutLevelW'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) out_q[out_wr_ptr_q] <= ram_rdata;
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

  // Writes of the buffered records are issued in order, up to OutDepth unanswered. Responses of
  // one ID come back in order, so each answers the oldest write.
  logic [OutLevelW-1:0] issued_q;
  logic [OutLevelW-1:0] skip_q;
  logic moved_q;
  logic [OutPtrW-1:0] issue_ptr;
  logic [IndexBitsW-1:0] issue_index;
  logic [RingIdxW-1:0] wr_index_q;
  logic [RingIdxW-1:0] wr_index_next_q;
  logic counted;
  logic lost_now;
  logic [IndexBitsW:0] addr_low_q;
  logic [HighW-1:0] addr_high_q;
  logic [HighW-1:0] addr_carry_q;
  stored_t head;
  logic head_overflow;

  assign issue_ptr = out_rd_ptr_q + OutPtrW'(issued_q);
  assign issue_index = wr_index_q[IndexBitsW-1:0] + IndexBitsW'(issued_q);

  // no write starts in the cycle of a response, nor while answers of rewritten writes are owed,
  // nor in the cycle after the issue index moved, while its address is still computed
  assign head_valid = out_level_q != issued_q && issued_q != OutLevelW'(OutDepth) && skip_q == '0
      && !moved_q && !resp_valid;
  assign head = out_q[issue_ptr];
  assign head_beats = {
    head.word3,
    head.word2,
    AxiDataW'(head.word1),
    word_zero(rec_type_e'(8'(head.rec_type)), head.tag, head.subframe, head_overflow, head.seq)
  };
  assign head_addr = {
    addr_low_q[IndexBitsW] ? addr_carry_q : addr_high_q, addr_low_q[IndexBitsW-1:0], RecordShift'(0)
  };

  logic [IndexBitsW-1:0] ring_offset;
  assign ring_offset = issue_index & ring_mask_q[IndexBitsW-1:0];

  always_ff @(posedge clk) begin
    addr_low_q   <= {1'b0, ring_base[RecordShift+:IndexBitsW]} + (IndexBitsW + 1)'(ring_offset);
    addr_high_q  <= ring_base[AxiAddrW-1-:HighW];
    addr_carry_q <= ring_base[AxiAddrW-1-:HighW] + HighW'(1);
  end

  // An error loses the oldest record and leaves the write index. The writes issued behind it went
  // to the slots after it, so their answers are skipped and their records are written again from
  // the failed slot once every answer is in.
  assign counted  = resp_valid && skip_q == '0;
  assign retire  = counted;
  assign lost_now = counted && !resp_ok;
  assign lost     = axi_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
      skip_q <= '0;
      moved_q <= 1'b0;
      wr_index_q <= '0;
      wr_index_next_q <= RingIdxW'(1);
      written <= 1'b0;
      axi_error <= 1'b0;
    end else begin
      moved_q <= pop || lost_now;
      if (resp_valid && skip_q != '0) skip_q <= skip_q - OutLevelW'(1);
      if (lost_now) begin
        issued_q <= '0;
        skip_q   <= issued_q - OutLevelW'(1);
      end else begin
        issued_q <= issued_q + OutLevelW'(pop) - OutLevelW'(counted);
      end
      // the increment is ready ahead, so the response only selects it
      if (counted && resp_ok) begin
        wr_index_q <= wr_index_next_q;
        wr_index_next_q <= wr_index_next_q + RingIdxW'(1);
      end
      written   <= counted && resp_ok;
      axi_error <= lost_now;
    end
  end

  // The overflow flag is pending from a drop until a write that carries it and was issued in or
  // after the cycle of the last drop is answered OKAY and counted. A drop therefore takes the right
  // to clear from every entry except one issued in the same cycle, which carries the flag.
  logic [OutDepth-1:0] clears_q;

  assign head_overflow  = overflow_q || drop_count != '0;
  assign overflow_clear = counted && resp_ok && clears_q[out_rd_ptr_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clears_q <= '0;
    end else begin
      if (drop_count != '0) clears_q <= '0;
      if (pop) clears_q[issue_ptr] <= head_overflow;
    end
  end

  assign wr_index = wr_index_q;
  assign pending  = in_valid != '0 || accept_index_q != wr_index_q + lost_index_q || drop_pend_q
      || skip_q != '0;

  // record bits that no record type uses are not stored
  logic unused_bits;
  assign unused_bits = ^{
    ring_base[RecordShift-1:0],
    ring_mask_q[RingIdxW-1:IndexBitsW],
    first_rec.rec_type[7:TypeW],
    first_rec.payload[0][AxiDataW-1:Word1W],
    second_rec.rec_type[7:TypeW],
    second_rec.payload[0][AxiDataW-1:Word1W]
  };

endmodule
