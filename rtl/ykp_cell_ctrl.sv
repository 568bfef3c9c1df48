module ykp_cell_ctrl
  import ykp_pkg::*;
#(
    parameter int unsigned RootsPerBeat = AxiDataW / 16,
    parameter int unsigned RowW = $clog2(MaxRoots / RootsPerBeat)
) (
    input logic clk,
    input logic rst_n,

    input  logic                 enable,
    input  logic                 aborting,
    input  logic [ AxiAddrW-1:8] dring_base,
    input  logic [RingLog2W-1:0] dring_log2,
    input  logic [ RingIdxW-1:0] dring_prod,
    input  logic [  FactorW-1:0] thresh_a,
    input  logic [ ThreshBW-1:0] thresh_b,
    input  logic [  FactorW-1:0] sidelobe,
    input  logic [  FactorW-1:0] pre_thresh,
    input  logic [  BudgetW-1:0] budget,
    input  logic [   GuardW-1:0] guard,
    output logic [ RingIdxW-1:0] dring_cons,
    output logic [    SlotW : 0] slots_used,
    output logic                 read_error,
    output logic                 desc_error,
    output logic                 drained,

    output logic                fetch_req,
    output logic [AxiAddrW-1:0] fetch_addr,
    input  logic                fetch_taken,
    input  logic                beat_valid,
    input  logic [AxiDataW-1:0] beat_data,
    input  logic                beat_error,
    input  logic                beat_last,
    input  logic                read_pending,
    input  logic                wr_pending,
    input  logic                fft_owed,

    output logic      arm_valid,
    output slot_t     arm_slot,
    output occ_cfg_t  arm_cfg,
    output logic      arm_late_plain,
    output logic      arm_late_marker,
    input  logic      arm_ready,
    input  logic      marker,
    input  subframe_t subframe,

    output occ_cfg_t [NumSlots-1:0] cfg,
    input  logic                    slot_free,
    input  slot_t                   slot_free_index,

    output logic                     root_we,
    output slot_t                    root_slot,
    output logic  [        RowW-1:0] root_row,
    output root_t [RootsPerBeat-1:0] root_data,

    output logic    rec_valid,
    output record_t rec,
    input  logic    rec_ack
);

  localparam int unsigned BeatW = $clog2(DescBeats);
  localparam int unsigned SettleW = 2;
  localparam logic [7:0] RatioLong = 8'd24;
  localparam logic [7:0] RatioShort = 8'd16;
  localparam logic [3:0] FftLog2Long = 4'd10;
  localparam logic [3:0] FftLog2Short = 4'd8;
  localparam logic [NzcW-1:0] NzcLongValue = NzcW'(NzcLong);
  localparam logic [NzcW-1:0] NzcShortValue = NzcW'(NzcShort);
  localparam logic [RootCountW-1:0] RootCountMax = RootCountW'(MaxRoots);

  typedef enum logic [2:0] {
    FetchIdle   = 3'd0,
    FetchIssue  = 3'd1,
    FetchData   = 3'd2,
    FetchCheck  = 3'd3,
    FetchShadow = 3'd4,
    FetchError  = 3'd5
  } fetch_state_e;

  fetch_state_e state_q;
  fetch_state_e state_d;

  // slot bookkeeping
  logic [NumSlots-1:0] in_use_q;
  logic [NumSlots-1:0] alloc_mask;
  logic [NumSlots-1:0] host_free_mask;
  logic [NumSlots-1:0] release_mask;
  slot_t free_slot;
  logic any_free;
  slot_t host_slot_q;

  // fetch control
  logic pending;
  logic start_fetch;
  logic host_free;
  logic last_beat;
  logic [RingIdxW-1:0] cons_q;
  logic [RingIdxW-1:0] index_q;
  logic [RingIdxW-1:0] index_mask;
  logic [AxiAddrW-1:0] addr_q;
  localparam int unsigned EntryLowW = RingLog2Max;
  localparam int unsigned EntryHighW = AxiAddrW - 8 - EntryLowW;

  logic [EntryLowW:0] entry_low_q;
  logic [EntryHighW-1:0] entry_high_q;
  logic [EntryHighW-1:0] entry_carry_q;
  logic [BeatW-1:0] beat_q;
  logic axi_error_q;

  // descriptor checks
  logic invalid_q;
  logic header_bad;
  logic [RootsPerBeat-1:0] root_bad;
  logic short_q;
  logic [RootCountW-1:0] count_q;
  logic [NzcW-1:0] nzc;
  logic [AxiDataW-1:0] word0_q;
  logic [AxiDataW-1:0] word1_q;
  desc_err_e code_q;
  logic late;
  logic late_plain_q;
  logic late_marker_q;
  subframe_t lead;

  // header fields
  logic [7:0] ratio;
  logic [3:0] fft_log2;
  logic [3:0] repetitions;
  logic [RootCountW-1:0] root_count;
  logic [NzcW-1:0] ncs;
  logic is_long;
  logic is_short;

  occ_cfg_t [NumSlots-1:0] cfg_q;
  logic [SettleW-1:0] settle_q;
  logic settle_ready;

  // slot allocation
  always_comb begin
    free_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!in_use_q[s]) begin
        free_slot = slot_t'(s);
      end
    end
  end

  assign any_free = !(&in_use_q);
  assign pending = dring_prod != cons_q;
  assign start_fetch = state_q == FetchIdle && enable && !aborting && pending && any_free;
  assign last_beat = state_q == FetchData && beat_valid && beat_last;

  always_comb begin
    host_free = 1'b0;
    unique case (state_q)
      FetchIssue: host_free = aborting;
      FetchData: host_free = last_beat && (axi_error_q || beat_error);
      FetchCheck: host_free = aborting;
      FetchShadow: host_free = aborting;
      FetchError: host_free = rec_ack;
      default: host_free = 1'b0;
    endcase
  end

  always_comb begin
    alloc_mask = '0;
    host_free_mask = '0;
    release_mask = '0;
    if (start_fetch) begin
      alloc_mask[free_slot] = 1'b1;
    end
    if (host_free) begin
      host_free_mask[host_slot_q] = 1'b1;
    end
    if (slot_free) begin
      release_mask[slot_free_index] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q & ~host_free_mask & ~release_mask) | alloc_mask;
    end
  end

  always_comb begin
    slots_used = '0;
    for (int s = 0; s < NumSlots; s++) begin
      slots_used = slots_used + (SlotW + 1)'(in_use_q[s]);
    end
  end

  // header decode
  assign ratio = beat_data[39:32];
  assign fft_log2 = beat_data[43:40];
  assign repetitions = beat_data[47:44];
  assign root_count = beat_data[54:48];
  assign ncs = word0_q[61:52];
  assign is_long = ratio == RatioLong && fft_log2 == FftLog2Long;
  assign is_short = ratio == RatioShort && fft_log2 == FftLog2Short;

  always_comb begin
    header_bad = 1'b0;
    if (!is_long && !is_short) begin
      header_bad = 1'b1;
    end
    if (!(repetitions == 4'd1 || (repetitions == 4'd2 && is_long))) begin
      header_bad = 1'b1;
    end
    if (root_count == '0 || root_count > RootCountMax) begin
      header_bad = 1'b1;
    end
    if (ncs >= (is_short ? NzcShortValue : NzcLongValue)) begin
      header_bad = 1'b1;
    end
  end

  // root range check
  assign nzc = short_q ? NzcShortValue : NzcLongValue;

  for (genvar j = 0; j < RootsPerBeat; j++) begin : g_root
    logic [RootCountW-1:0] position;
    root_t root;

    assign position = RootCountW'({beat_q - BeatW'(DescHeaderBeats), 2'(j)});
    assign root = beat_data[16*j+:NzcW];
    assign root_bad[j] = position < count_q && (root == '0 || root >= nzc);
    assign root_data[j] = root;
  end

  assign root_we = state_q == FetchData && beat_valid && beat_q >= BeatW'(DescHeaderBeats);
  assign root_slot = host_slot_q;
  assign root_row = RowW'(beat_q - BeatW'(DescHeaderBeats));

  // late check, prepared a cycle ahead. The next count is this count plus this marker, so
  // only the marker of the arm cycle itself selects between the two results.
  assign lead = word0_q[SubframeW-1:0] - subframe - SubframeW'(marker);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_plain_q  <= 1'b1;
      late_marker_q <= 1'b1;
    end else begin
      late_plain_q <= lead == '0 || lead[SubframeW-1];
      late_marker_q <= lead == '0 || lead == SubframeW'(1)
          || (lead[SubframeW-1] && lead[SubframeW-2:0] != '0);
    end
  end

  assign late = marker ? late_marker_q : late_plain_q;

  // ring entry address, registered in two steps: the mask, then the add of the ring index into the
  // low base bits beside both values of the high bits, which the carry selects at the fetch. A new
  // DRING_LOG2 applies from the third cycle after its write, and the consumer index settles at
  // least two cycles before the next fetch can start.
  always_ff @(posedge clk) begin
    if (!rst_n) index_mask <= '0;
    else index_mask <= ~({RingIdxW{1'b1}} << dring_log2);
  end

  always_ff @(posedge clk) begin
    entry_low_q   <= {1'b0, dring_base[8+:EntryLowW]} + (EntryLowW + 1)'(cons_q & index_mask);
    entry_high_q  <= dring_base[AxiAddrW-1-:EntryHighW];
    entry_carry_q <= dring_base[AxiAddrW-1-:EntryHighW] + EntryHighW'(1);
  end

  // fetch sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FetchIdle: begin
        if (start_fetch) begin
          state_d = FetchIssue;
        end
      end
      FetchIssue: begin
        if (aborting) begin
          state_d = FetchIdle;
        end else if (fetch_taken) begin
          state_d = FetchData;
        end
      end
      FetchData: begin
        if (last_beat) begin
          state_d = (axi_error_q || beat_error) ? FetchIdle : FetchCheck;
        end
      end
      FetchCheck: begin
        if (aborting) begin
          state_d = FetchIdle;
        end else if (invalid_q) begin
          state_d = FetchError;
        end else begin
          state_d = FetchShadow;
        end
      end
      FetchShadow: begin
        if (aborting) begin
          state_d = FetchIdle;
        end else if (arm_ready) begin
          state_d = late ? FetchError : FetchIdle;
        end
      end
      FetchError: begin
        if (rec_ack) begin
          state_d = FetchIdle;
        end
      end
      default: state_d = FetchIdle;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= FetchIdle;
      host_slot_q <= '0;
      cons_q      <= '0;
      index_q     <= '0;
      beat_q      <= '0;
      axi_error_q <= 1'b0;
      invalid_q   <= 1'b0;
      short_q     <= 1'b0;
      count_q     <= '0;
      code_q      <= DescErrField;
    end else begin
      state_q <= state_d;

      if (start_fetch) begin
        host_slot_q <= free_slot;
        index_q     <= cons_q;
        beat_q      <= '0;
        axi_error_q <= 1'b0;
        invalid_q   <= 1'b0;
      end

      if (state_q == FetchData && beat_valid) begin
        beat_q <= beat_q + 1'b1;
        if (beat_error) begin
          axi_error_q <= 1'b1;
        end
        if (beat_q == BeatW'(1)) begin
          short_q <= is_short;
          count_q <= root_count;
          if (header_bad) begin
            invalid_q <= 1'b1;
          end
        end
        if (beat_q >= BeatW'(DescHeaderBeats) && |root_bad) begin
          invalid_q <= 1'b1;
        end
      end

      if (last_beat && !(axi_error_q || beat_error)) begin
        cons_q <= cons_q + 1'b1;
      end

      if (state_q == FetchCheck) begin
        code_q <= DescErrField;
      end else if (state_q == FetchShadow && arm_ready) begin
        code_q <= DescErrLate;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fetch) begin
      addr_q <= {
        entry_low_q[EntryLowW] ? entry_carry_q : entry_high_q, entry_low_q[EntryLowW-1:0], 8'd0
      };
    end
    if (state_q == FetchData && beat_valid && beat_q == '0) begin
      word0_q <= beat_data;
    end
    if (state_q == FetchData && beat_valid && beat_q == BeatW'(1)) begin
      word1_q <= beat_data;
    end
  end

  // occasion configuration of every slot
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic write_slot;

    assign write_slot = state_q == FetchData && beat_valid && host_slot_q == slot_t'(s);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cfg_q[s] <= '0;
      end else begin
        if (start_fetch && free_slot == slot_t'(s)) begin
          cfg_q[s].thresh_a   <= thresh_a;
          cfg_q[s].thresh_b   <= thresh_b;
          cfg_q[s].sidelobe   <= sidelobe;
          cfg_q[s].pre_thresh <= pre_thresh;
          cfg_q[s].budget     <= budget;
          cfg_q[s].guard      <= guard;
        end
        if (write_slot && beat_q == '0) begin
          cfg_q[s].start_subframe <= beat_data[15:0];
          cfg_q[s].sample_offset  <= beat_data[35:16];
          cfg_q[s].cp_length      <= beat_data[51:36];
          cfg_q[s].ncs            <= beat_data[61:52];
        end
        if (write_slot && beat_q == BeatW'(1)) begin
          cfg_q[s].freq_shift <= beat_data[31:0];
          cfg_q[s].short_seq  <= ratio == RatioShort;
          cfg_q[s].two_reps   <= repetitions == 4'd2;
          cfg_q[s].root_count <= root_count;
          cfg_q[s].tag        <= beat_data[63:56];
        end
      end
    end
  end

  assign cfg = cfg_q;

  // The offered configuration leaves a register, so the front end has most of the cycle for its
  // sums. A slot's fields are last written on the second beat of its fetch, many cycles before the
  // shadow state, so the copy is current whenever arm_valid is high.
  occ_cfg_t arm_cfg_q;

  always_ff @(posedge clk) begin
    arm_cfg_q <= cfg_q[host_slot_q];
  end

  // abort drain, held a few cycles so a record pushed with the last release is seen as pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!aborting || |in_use_q || read_pending || wr_pending || fft_owed) begin
      settle_q <= '0;
    end else if (!settle_ready) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settle_ready = &settle_q;
  assign drained = aborting && settle_ready && !(|in_use_q) && !read_pending && !wr_pending
      && !fft_owed;

  // outputs
  assign dring_cons = cons_q;
  assign read_error = last_beat && (axi_error_q || beat_error);
  assign desc_error = state_q == FetchError && rec_ack;

  assign fetch_req = state_q == FetchIssue && !aborting;
  assign fetch_addr = addr_q;

  assign arm_valid = state_q == FetchShadow && !aborting;
  assign arm_late_plain = late_plain_q;
  assign arm_late_marker = late_marker_q;
  assign arm_slot = host_slot_q;
  assign arm_cfg = arm_cfg_q;

  assign rec_valid = state_q == FetchError;

  always_comb begin
    rec = '0;
    rec.rec_type = RecDescError;
    rec.tag = word1_q[63:56];
    rec.subframe = word0_q[SubframeW-1:0];
    rec.payload[0] = {40'd0, index_q, code_q};
    rec.payload[1] = word0_q;
    rec.payload[2] = word1_q;
  end

endmodule
