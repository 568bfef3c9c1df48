module ykp_ul_host_fetch
  import ykp_ul_pkg::*;
#(
    parameter int unsigned StoreAddrW = CellW + DescSlotW + AllocW
) (
    input logic clk,
    input logic rst_n,

    ykp_ul_fetch_if.host fetch,
    ykp_ul_desc_if.host  desc,

    input logic  [NumCells-1:0]                enable,
    input logic  [NumCells-1:0]                abort,
    input addr_t [NumCells-1:0]                dring_base,
    input logic  [NumCells-1:0][RingLog2W-1:0] dring_log2,
    input logic  [NumCells-1:0][ RingIdxW-1:0] dring_prod,

    output logic [NumCells-1:0][RingIdxW-1:0] dring_cons,
    output logic [NumCells-1:0][1:0] held,
    output logic [NumCells-1:0] fetch_error,
    output logic [NumCells-1:0] busy,

    output logic                    store_wr_en,
    output logic   [StoreAddrW-1:0] store_wr_addr,
    output alloc_t                  store_wr_data
);

  typedef enum logic [2:0] {
    FetchIdle      = 3'd0,
    FetchDescReq   = 3'd1,
    FetchDescWait  = 3'd2,
    FetchAllocReq  = 3'd3,
    FetchAllocWait = 3'd4,
    FetchDrain     = 3'd5,
    FetchHand      = 3'd6
  } fetch_e;

  typedef struct packed {
    logic error;
    logic [RingIdxW-1:0] index;
    logic [DescSlotW-1:0] slot;
    tag_t tag;
    addr_t grid_addr;
    logic [StrideW-1:0] stride;
    logic ext_cp;
    logic [AllocCountW-1:0] alloc_count;
    addr_t table_addr;
  } desc_t;

  fetch_e [NumCells-1:0] state_q;
  desc_t [NumCells-1:0] desc_q;
  logic [NumCells-1:0][NumDescSlots-1:0] slot_used_q;
  logic [NumCells-1:0][RingIdxW-1:0] cons_q;
  logic [NumCells-1:0][RingLog2Max-1:0] entry_offset_q;
  addr_t [NumCells-1:0] entry_addr_q;
  logic [NumCells-1:0] discard_q;
  logic [NumCells-1:0] read_error_q;
  logic [NumCells-1:0][FetchBeatsW-1:0] beat_count_q;
  logic [NumCells-1:0][AllocBeats-2:0][AxiDataW-1:0] partial_q;

  // registered response
  logic beat_valid_q;
  cell_t beat_cell_q;
  beat_t beat_data_q;
  logic beat_error_q;

  // request register
  logic req_valid_q;
  addr_t req_addr_q;
  logic [FetchBeatsW-1:0] req_beats_q;
  cell_t req_cell_q;
  logic req_free;
  logic [NumCells-1:0] req_want;
  logic req_load;
  cell_t req_pick;
  cell_t req_last_q;

  // handoff select
  logic [NumCells-1:0] hand_want;
  cell_t hand_pick;
  cell_t hand_last_q;
  cell_t hand_cur_q;
  logic hand_hold_q;
  logic hand_fire;

  // allocation record write stage
  logic record_done;
  alloc_t record_alloc;
  logic [AllocBeats*AxiDataW-1:0] record_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_cell_q  <= '0;
      beat_data_q  <= '0;
      beat_error_q <= 1'b0;
    end else begin
      beat_valid_q <= fetch.rsp_valid;
      beat_cell_q  <= fetch.rsp_cell;
      beat_data_q  <= fetch.rsp_data;
      beat_error_q <= fetch.rsp_error;
    end
  end

  // request arbitration
  for (genvar c = 0; c < NumCells; c++) begin : g_want
    assign req_want[c]  = (state_q[c] == FetchDescReq || state_q[c] == FetchAllocReq) && !abort[c];
    assign hand_want[c] = state_q[c] == FetchHand;
  end

  assign req_free = !req_valid_q || fetch.req_ready;
  assign req_load = req_free && req_want != '0;

  always_comb begin
    if (req_want == '1) req_pick = ~req_last_q;
    else req_pick = req_want[1] ? cell_t'(1) : cell_t'(0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_addr_q  <= '0;
      req_beats_q <= '0;
      req_cell_q  <= '0;
      req_last_q  <= cell_t'(1);
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_cell_q  <= req_pick;
        req_last_q  <= req_pick;
        if (state_q[req_pick] == FetchDescReq) begin
          req_addr_q  <= entry_addr_q[req_pick];
          req_beats_q <= FetchBeatsW'(1);
        end else begin
          req_addr_q  <= desc_q[req_pick].table_addr;
          req_beats_q <= FetchBeatsW'({desc_q[req_pick].alloc_count, 2'b00});
        end
      end else if (fetch.req_ready) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign fetch.req_valid = req_valid_q;
  assign fetch.req_addr  = req_addr_q;
  assign fetch.req_beats = req_beats_q;
  assign fetch.req_cell  = req_cell_q;

  // descriptor index within the ring
  function automatic logic [RingLog2Max-1:0] ring_slot(input logic [RingLog2Max-1:0] index,
                                                       input logic [RingLog2W-1:0] log2);
    logic [RingLog2Max-1:0] mask;
    mask = ~({RingLog2Max{1'b1}} << log2);
    return index & mask;
  endfunction

  // descriptor checks, bit 111 reserved
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic desc_t parse_desc(input beat_t beat, input logic [RingIdxW-1:0] index,
                                       input logic [DescSlotW-1:0] slot);
    desc_t d;
    logic [AllocCountW-1:0] count;
    logic [1:0] cp;
    d.index = index;
    d.slot = slot;
    d.grid_addr = beat[DescGridLsb+:AxiAddrW];
    d.stride = beat[DescStrideLsb+:StrideW];
    d.table_addr = beat[DescAllocAddrLsb+:AxiAddrW];
    count = beat[DescAllocCountLsb+:AllocCountW];
    cp = beat[DescCpLsb+:2];
    d.alloc_count = count;
    d.ext_cp = cp[0];
    d.tag = beat[DescTagLsb+:TagW];
    d.error = d.grid_addr[3:0] != '0 || d.stride[3:0] != '0 || d.stride < StrideW'(MinStride)
        || d.table_addr[5:0] != '0 || count == '0 || count > AllocCountW'(MaxAllocs) || cp[1];
    return d;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ring base plus entry offset, with the part above the offset formed for both carries
  localparam int unsigned EntryLowW = RingLog2Max + 4;

  function automatic addr_t entry_address(input addr_t base, input logic [RingLog2Max-1:0] offset);
    logic [EntryLowW:0] low;
    logic [AxiAddrW-EntryLowW-1:0] high_plain;
    logic [AxiAddrW-EntryLowW-1:0] high_carry;
    low = {1'b0, base[EntryLowW-1:0]} + {1'b0, offset, 4'd0};
    high_plain = base[AxiAddrW-1:EntryLowW];
    high_carry = base[AxiAddrW-1:EntryLowW] + 1'b1;
    return {low[EntryLowW] ? high_carry : high_plain, low[EntryLowW-1:0]};
  endfunction

  // per-cell fetch sequence
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic beat_here;
    logic loaded;
    logic released;
    logic [DescSlotW-1:0] free_slot;
    logic start;
    logic abandon;
    logic last_beat;
    logic dropping;
    desc_t parsed;

    assign beat_here = beat_valid_q && beat_cell_q == cell_t'(c);
    assign loaded = req_load && req_pick == cell_t'(c);
    assign released = desc.release_valid && desc.release_cell == cell_t'(c);
    assign free_slot = slot_used_q[c][0] ? DescSlotW'(1) : DescSlotW'(0);
    assign start = state_q[c] == FetchIdle && enable[c] && !abort[c]
        && dring_prod[c] != cons_q[c] && slot_used_q[c] != '1;
    assign last_beat = beat_count_q[c] == FetchBeatsW'({desc_q[c].alloc_count, 2'b00}) - 1'b1;
    assign dropping = discard_q[c] || abort[c];
    assign parsed = parse_desc(beat_data_q, cons_q[c], desc_q[c].slot);

    always_comb begin
      abandon = 1'b0;
      fetch_error[c] = 1'b0;
      unique case (state_q[c])
        FetchDescReq, FetchAllocReq: abandon = abort[c];
        FetchDescWait: begin
          abandon = beat_here && (dropping || beat_error_q);
          fetch_error[c] = beat_here && !dropping && beat_error_q;
        end
        FetchAllocWait: begin
          abandon = beat_here && last_beat && (dropping || beat_error_q || read_error_q[c]);
          fetch_error[c] = beat_here && last_beat && !dropping && (beat_error_q || read_error_q[c]);
        end
        default: ;
      endcase
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[c]      <= FetchIdle;
        desc_q[c]       <= '0;
        slot_used_q[c]  <= '0;
        cons_q[c]       <= '0;
        discard_q[c]    <= 1'b0;
        read_error_q[c] <= 1'b0;
        beat_count_q[c] <= '0;
      end else begin
        // slots
        for (int s = 0; s < NumDescSlots; s++) begin
          if (start && free_slot == DescSlotW'(s)) begin
            slot_used_q[c][s] <= 1'b1;
          end else if ((released && desc.release_slot == DescSlotW'(s))
                       || (abandon && desc_q[c].slot == DescSlotW'(s))) begin
            slot_used_q[c][s] <= 1'b0;
          end
        end

        if (abort[c] && (state_q[c] == FetchDescWait || state_q[c] == FetchAllocWait)) begin
          discard_q[c] <= 1'b1;
        end

        unique case (state_q[c])
          FetchIdle: begin
            discard_q[c]    <= 1'b0;
            read_error_q[c] <= 1'b0;
            if (start) begin
              desc_q[c].slot <= free_slot;
              state_q[c] <= FetchDescReq;
            end
          end
          FetchDescReq: begin
            if (abandon) state_q[c] <= FetchIdle;
            else if (loaded) state_q[c] <= FetchDescWait;
          end
          FetchDescWait: begin
            if (abandon) begin
              state_q[c] <= FetchIdle;
            end else if (beat_here) begin
              desc_q[c] <= parsed;
              beat_count_q[c] <= '0;
              if (parsed.error) begin
                cons_q[c]  <= cons_q[c] + 1'b1;
                state_q[c] <= FetchHand;
              end else begin
                state_q[c] <= FetchAllocReq;
              end
            end
          end
          FetchAllocReq: begin
            if (abandon) state_q[c] <= FetchIdle;
            else if (loaded) state_q[c] <= FetchAllocWait;
          end
          FetchAllocWait: begin
            if (beat_here) begin
              beat_count_q[c] <= beat_count_q[c] + 1'b1;
              if (beat_error_q) read_error_q[c] <= 1'b1;
              if (abandon) state_q[c] <= FetchIdle;
              else if (last_beat) state_q[c] <= FetchDrain;
            end
          end
          FetchDrain: begin
            cons_q[c]  <= cons_q[c] + 1'b1;
            state_q[c] <= FetchHand;
          end
          FetchHand: begin
            if (hand_fire && hand_pick == cell_t'(c)) state_q[c] <= FetchIdle;
          end
          default: state_q[c] <= FetchIdle;
        endcase
      end
    end

    // first three words of each allocation record wait here for the fourth
    always_ff @(posedge clk) begin
      if (beat_here && state_q[c] == FetchAllocWait && beat_count_q[c][1:0] != 2'd3) begin
        partial_q[c][beat_count_q[c][1:0]] <= beat_data_q;
      end
    end

    // entry address kept ready ahead of the request, over two cycles to keep the mask off the
    // adder. A new cons_q is used no earlier than two cycles later, after the hand and idle states.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_offset_q[c] <= '0;
        entry_addr_q[c]   <= '0;
      end else begin
        entry_offset_q[c] <= ring_slot(cons_q[c][RingLog2Max-1:0], dring_log2[c]);
        entry_addr_q[c]   <= entry_address(dring_base[c], entry_offset_q[c]);
      end
    end

    assign dring_cons[c] = cons_q[c];
    assign held[c] = 2'(slot_used_q[c][0]) + 2'(slot_used_q[c][1]);
    assign busy[c] = state_q[c] != FetchIdle;
  end

  // allocation record check and store write
  assign record_done = beat_valid_q && state_q[beat_cell_q] == FetchAllocWait
      && beat_count_q[beat_cell_q][1:0] == 2'd3;
  assign record_bits = {beat_data_q, partial_q[beat_cell_q]};

  ykp_ul_host_check u_check (
      .record(record_bits),
      .alloc (record_alloc)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_wr_en   <= 1'b0;
      store_wr_addr <= '0;
      store_wr_data <= '0;
    end else begin
      store_wr_en <= record_done;
      if (record_done) begin
        store_wr_addr <= {
          beat_cell_q, desc_q[beat_cell_q].slot, beat_count_q[beat_cell_q][FetchBeatsW-2:2]
        };
        store_wr_data <= record_alloc;
      end
    end
  end

  // descriptor handoff, held on the same cell until taken
  always_comb begin
    if (hand_hold_q) hand_pick = hand_cur_q;
    else if (hand_want == '1) hand_pick = ~hand_last_q;
    else hand_pick = hand_want[1] ? cell_t'(1) : cell_t'(0);
  end

  assign hand_fire = hand_want != '0 && desc.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hand_last_q <= cell_t'(1);
      hand_cur_q  <= '0;
      hand_hold_q <= 1'b0;
    end else begin
      if (hand_fire) hand_last_q <= hand_pick;
      hand_cur_q  <= hand_pick;
      hand_hold_q <= hand_want != '0 && !desc.ready;
    end
  end

  assign desc.valid = hand_want != '0;
  assign desc.cell_id = hand_pick;
  assign desc.desc_slot = desc_q[hand_pick].slot;
  assign desc.desc_index = desc_q[hand_pick].index;
  assign desc.desc_error = desc_q[hand_pick].error;
  assign desc.tag = desc_q[hand_pick].tag;
  assign desc.grid_addr = desc_q[hand_pick].grid_addr;
  assign desc.stride = desc_q[hand_pick].stride;
  assign desc.ext_cp = desc_q[hand_pick].ext_cp;
  assign desc.alloc_count = desc_q[hand_pick].alloc_count;

  logic unused_rsp;
  assign unused_rsp = fetch.rsp_last;

endmodule
