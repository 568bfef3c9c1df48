module ykp_ul_eq
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.eq item,
    ykp_ul_beat_if.dst data,
    ykp_ul_weight_if.eq weight,
    ykp_ul_slope_if.eq slope,
    ykp_ul_out_if.eq out,
    ykp_ul_ctl_if.eq ctl
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Slots = 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned GroupW = 6;
  localparam int unsigned WeightBufDepth = 256;
  localparam int unsigned WeightBufW = MaxLayers * NumAntennas * 2 * WeightW + WeightExpW;
  localparam int unsigned Places = 4;
  localparam int unsigned PlaceW = 2;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned ScShiftW = 6;
  localparam int unsigned PhaseIdxW = 12;
  localparam int unsigned TrigW = 16;
  localparam int unsigned Latency = 13;
  localparam int unsigned ByteOffsetW = 17;

  logic live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // item queue, oldest first; the data side works on entry 0
  item_t [QueueDepth-1:0] queue_q;
  logic [QueueDepth-1:0] queue_valid_q;
  logic [1:0] weight_sel_q;
  logic [QueueDepth-1:0] queue_drop;
  logic item_done;

  assign item.eq_ready = rst_n && live_q && !queue_valid_q[QueueDepth-1];

  for (genvar e = 0; e < QueueDepth; e++) begin : g_drop
    assign queue_drop[e] = queue_valid_q[e] && ctl.abort[queue_q[e].cell_id];
  end

  item_t head;
  logic  head_valid;

  assign head = queue_q[0];
  assign head_valid = queue_valid_q[0] && !queue_drop[0];

  // slope queue
  logic [QueueDepth-1:0][MaxLayers-1:0][AngleW-1:0] slope_start_q;
  logic [QueueDepth-1:0][MaxLayers-1:0][AngleW-1:0] slope_step_q;
  cell_t [QueueDepth-1:0] slope_cell_q;
  logic [QueueDepth-1:0] slope_valid_q;
  logic [QueueDepth-1:0] slope_drop;
  logic slope_drop_beat;
  logic slope_take;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_slope_drop
    assign slope_drop[e] = slope_valid_q[e] && ctl.abort[slope_cell_q[e]];
  end

  assign slope_drop_beat = ctl.abort[slope.cell_id];
  assign slope.ready = rst_n && live_q && (slope_drop_beat || !slope_valid_q[QueueDepth-1]);
  assign slope_take = slope.valid && slope.ready && !slope_drop_beat;

  // weight side position
  item_t witem;
  logic witem_valid;
  logic [ChunkW-1:0] wchunk_q;
  logic [5:0] wsc_q;
  logic [GroupW-1:0] wgroup_q;
  logic [SlotW-1:0] wr_slot_q;
  logic [SlotW-1:0] rd_slot_q;
  logic [Slots-1:0] slot_full_q;
  logic [Slots-1:0] open_q;
  logic [Slots-1:0] early;
  logic wr_slot_full;
  logic rd_slot_open;
  logic weight_drop_beat;
  logic weight_take;
  logic wchunk_end;
  logic witem_end;

  assign witem = queue_q[weight_sel_q[0]];
  assign witem_valid = weight_sel_q < 2'(QueueDepth) && queue_valid_q[weight_sel_q[0]] &&
      !queue_drop[weight_sel_q[0]];
  // slot pointers never reach 3
  assign wr_slot_full = (slot_full_q & (Slots'(1) << wr_slot_q)) != '0;
  assign rd_slot_open = (open_q & (Slots'(1) << rd_slot_q)) != '0;

  assign weight_drop_beat = ctl.abort[weight.cell_id];
  assign weight.ready = rst_n && live_q && (weight_drop_beat || (witem_valid && !wr_slot_full));
  assign weight_take = weight.valid && weight.ready && !weight_drop_beat;
  assign wchunk_end = wsc_q + 6'(witem.spacing) == chunk_length(witem.num_rb, wchunk_q);
  assign witem_end = wchunk_end && wchunk_q == chunk_count(witem.num_rb) - 1'b1;

  // data side position
  logic [ChunkW-1:0] chunk_q;
  logic [2:0] symbol_q;
  logic [5:0] sc_q;
  logic [GroupW-1:0] group_q;
  logic [SpacingW-1:0] sub_q;
  logic [PlaceW-1:0] place_q;
  logic [MaxLayers-1:0][AngleW-1:0] chunk_phase_q;
  logic [MaxLayers-1:0][AngleW-1:0] phase_q;

  logic [5:0] chunk_len;
  logic at_start_q;
  logic [2:0] symbol_count;
  logic symbol_end;
  logic chunk_end;
  logic place_free;
  logic [PlaceW-1:0] fill_place;
  logic data_drop_beat;
  logic can_take;
  logic take;

  assign chunk_len = chunk_length(head.num_rb, chunk_q);
  assign symbol_count = data_symbol_count(head.ext_cp, head.shortened, head.slot);
  assign symbol_end = sc_q == chunk_len - 1'b1;
  assign chunk_end = symbol_end && symbol_q == symbol_count - 1'b1;
  assign item_done = take && chunk_end && chunk_q == chunk_count(head.num_rb) - 1'b1;

  assign data_drop_beat = ctl.abort[data.cell_id];
  assign can_take = head_valid && slope_valid_q[0] && !slope_drop[0] && rd_slot_open &&
      (sc_q != '0 || place_free);
  assign data.ready = rst_n && live_q && (data_drop_beat || can_take);
  assign take = data.valid && data.ready && !data_drop_beat;

  // phase of this subcarrier
  logic first_beat;
  logic [MaxLayers-1:0][AngleW-1:0] chunk_phase;
  logic [MaxLayers-1:0][AngleW-1:0] phase;

  assign first_beat = at_start_q;

  // the phase sums are split in halves with both carries into the upper half, because a ripple
  // over all 24 bits behind the phase select does not meet the clock.
  localparam int unsigned AngleLowW = AngleW / 2;
  localparam int unsigned AngleHighW = AngleW - AngleLowW;

  function automatic logic [AngleW-1:0] add_angle(input logic [AngleW-1:0] a,
                                                  input logic [AngleW-1:0] b);
    logic [AngleLowW:0] low;
    logic [AngleHighW-1:0] high_carry;
    logic [AngleHighW-1:0] high_plain;
    low = (AngleLowW + 1)'(a[AngleLowW-1:0]) + (AngleLowW + 1)'(b[AngleLowW-1:0]);
    high_plain = a[AngleW-1:AngleLowW] + b[AngleW-1:AngleLowW];
    high_carry = a[AngleW-1:AngleLowW] + b[AngleW-1:AngleLowW] + 1'b1;
    return {low[AngleLowW] ? high_carry : high_plain, low[AngleLowW-1:0]};
  endfunction

  logic [MaxLayers-1:0][AngleW-1:0] step48;

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      chunk_phase[l] = first_beat ? slope_start_q[0][l] : chunk_phase_q[l];
      phase[l] = (sc_q == '0) ? chunk_phase[l] : phase_q[l];
      step48[l] = (slope_step_q[0][l] << 5) + (slope_step_q[0][l] << 4);
    end
  end

  // output place of a new data symbol
  logic reserve;
  logic [ByteOffsetW-1:0] row;
  logic [ByteOffsetW-1:0] offset;

  assign reserve = take && sc_q == '0;
  assign row = ByteOffsetW'(48 * 32'(head.num_rb) * 32'(32'(output_symbol_base(
      head.ext_cp, head.slot
  )) + 32'(symbol_q)));
  assign offset = row + ByteOffsetW'(192 * 32'(chunk_q));

  // the burst addresses are added a cycle after the reservation, off the offset multiplier's path.
  // The place is read out no earlier than Latency cycles later.
  logic addr_valid_q;
  logic [PlaceW-1:0] addr_place_q;
  addr_t [MaxLayers-1:0] addr_base_q;
  logic [ByteOffsetW-1:0] addr_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) addr_valid_q <= 1'b0;
    else addr_valid_q <= reserve;
    if (reserve) begin
      addr_place_q  <= fill_place;
      addr_base_q   <= head.out_addr;
      addr_offset_q <= offset;
    end
  end

  // queue updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      weight_sel_q  <= '0;
    end else begin
      logic [QueueDepth-1:0] keep;
      logic [QueueDepth-1:0] next_valid;
      logic [1:0] next_sel;
      item_t [QueueDepth-1:0] next_queue;
      logic [1:0] sel;
      keep = queue_valid_q & ~queue_drop;
      if (item_done) keep[0] = 1'b0;
      sel = weight_sel_q;
      if (weight_take && witem_end) sel = sel + 1'b1;
      next_sel = '0;
      for (int e = 0; e < QueueDepth; e++) begin
        if (keep[e] && 2'(e) < sel) next_sel = next_sel + 1'b1;
      end
      next_queue = queue_q;
      next_valid = '0;
      if (keep[0]) begin
        next_valid[0] = 1'b1;
        if (keep[1]) next_valid[1] = 1'b1;
      end else if (keep[1]) begin
        next_queue[0] = queue_q[1];
        next_valid[0] = 1'b1;
      end
      if (item.fire) begin
        if (!next_valid[0]) begin
          next_queue[0] = item.item;
          next_valid[0] = 1'b1;
        end else begin
          next_queue[1] = item.item;
          next_valid[1] = 1'b1;
        end
      end
      queue_q <= next_queue;
      queue_valid_q <= next_valid;
      weight_sel_q <= next_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_valid_q <= '0;
    end else begin
      logic [QueueDepth-1:0] keep;
      keep = slope_valid_q & ~slope_drop;
      if (item_done) keep[0] = 1'b0;
      if (keep[0]) begin
        slope_valid_q[0] <= 1'b1;
        slope_valid_q[1] <= keep[1];
        if (slope_take) begin
          slope_valid_q[1] <= 1'b1;
          slope_start_q[1] <= slope.start;
          slope_step_q[1]  <= slope.step;
          slope_cell_q[1]  <= slope.cell_id;
        end
      end else begin
        slope_valid_q[0] <= keep[1] || slope_take;
        slope_valid_q[1] <= keep[1] && slope_take;
        if (keep[1]) begin
          slope_start_q[0] <= slope_start_q[1];
          slope_step_q[0]  <= slope_step_q[1];
          slope_cell_q[0]  <= slope_cell_q[1];
        end
        if (slope_take) begin
          slope_start_q[keep[1]] <= slope.start;
          slope_step_q[keep[1]]  <= slope.step;
          slope_cell_q[keep[1]]  <= slope.cell_id;
        end
      end
    end
  end

  // the data side may also enter the chunk whose weights are still coming, behind them. A place is
  // opened from the previous cycle's counters once the group after the data side's current one is
  // written, which covers the one group that the data side can move in a cycle.
  for (genvar s = 0; s < Slots; s++) begin : g_early
    assign early[s] = weight_sel_q == '0 && wr_slot_q == SlotW'(s) && rd_slot_q == SlotW'(s) &&
        (GroupW + 1)'(group_q) + 1'b1 < (GroupW + 1)'(wgroup_q);
  end

  // weight buffer of three chunks
  logic head_abort;
  logic witem_abort;

  assign head_abort  = queue_drop[0];
  assign witem_abort = weight_sel_q < 2'(QueueDepth) && queue_drop[weight_sel_q[0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wchunk_q <= '0;
      wsc_q <= '0;
      wgroup_q <= '0;
      wr_slot_q <= '0;
      rd_slot_q <= '0;
      slot_full_q <= '0;
    end else begin
      if (witem_abort) begin
        wchunk_q <= '0;
        wsc_q <= '0;
        wgroup_q <= '0;
      end else if (weight_take) begin
        if (wchunk_end) begin
          wsc_q <= '0;
          wgroup_q <= '0;
          wchunk_q <= witem_end ? '0 : wchunk_q + 1'b1;
        end else begin
          wsc_q <= wsc_q + 6'(witem.spacing);
          wgroup_q <= wgroup_q + 1'b1;
        end
      end
      if (head_abort) begin
        wr_slot_q   <= '0;
        rd_slot_q   <= '0;
        slot_full_q <= '0;
        open_q      <= '0;
      end else begin
        if (weight_take && wchunk_end) begin
          wr_slot_q <= (wr_slot_q == SlotW'(Slots - 1)) ? '0 : wr_slot_q + 1'b1;
        end
        if (take && chunk_end) begin
          rd_slot_q <= (rd_slot_q == SlotW'(Slots - 1)) ? '0 : rd_slot_q + 1'b1;
        end
        for (int s = 0; s < Slots; s++) begin
          if (weight_take && wchunk_end && wr_slot_q == SlotW'(s)) begin
            slot_full_q[s] <= 1'b1;
            open_q[s] <= 1'b1;
          end else if (take && chunk_end && rd_slot_q == SlotW'(s)) begin
            slot_full_q[s] <= 1'b0;
            open_q[s] <= 1'b0;
          end else begin
            open_q[s] <= slot_full_q[s] || early[s];
          end
        end
      end
    end
  end

  logic [WeightBufW-1:0] weight_word;

  ykp_ram_2p #(
      .Depth(WeightBufDepth),
      .Width(WeightBufW)
  ) u_weights (
      .clk(clk),
      .wr_en(weight_take),
      .wr_addr({wr_slot_q, wgroup_q}),
      .wr_data({weight.exponent, weight.weight}),
      .rd_en(take),
      .rd_addr({rd_slot_q, group_q}),
      .rd_data(weight_word)
  );

  // data side counters, with a flag for all of them at zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_q <= '0;
      symbol_q <= '0;
      sc_q <= '0;
      group_q <= '0;
      sub_q <= '0;
      place_q <= '0;
      at_start_q <= 1'b1;
    end else if (head_abort) begin
      chunk_q <= '0;
      symbol_q <= '0;
      sc_q <= '0;
      group_q <= '0;
      sub_q <= '0;
      at_start_q <= 1'b1;
    end else if (take) begin
      at_start_q <= item_done;
      if (reserve) place_q <= fill_place;
      if (symbol_end) begin
        sc_q <= '0;
        group_q <= '0;
        sub_q <= '0;
        if (chunk_end) begin
          symbol_q <= '0;
          chunk_q  <= item_done ? '0 : chunk_q + 1'b1;
        end else begin
          symbol_q <= symbol_q + 1'b1;
        end
      end else begin
        sc_q <= sc_q + 1'b1;
        if (sub_q == head.spacing - 1'b1) begin
          sub_q   <= '0;
          group_q <= group_q + 1'b1;
        end else begin
          sub_q <= sub_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int l = 0; l < MaxLayers; l++) begin
        phase_q[l] <= add_angle(phase[l], slope_step_q[0][l]);
        chunk_phase_q[l] <= chunk_end ? add_angle(chunk_phase[l], step48[l]) : chunk_phase[l];
      end
    end
  end

  // pipeline tags
  logic [Latency:1] pipe_valid_q;
  cell_t [Latency:1] pipe_cell_q;
  logic [Latency:1][PlaceW-1:0] pipe_place_q;
  logic [Latency:1][BeatIdxW-1:0] pipe_beat_q;
  logic [Latency:1][1:0] pipe_lane_q;
  logic [Latency:1] pipe_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[Latency-1:1], take};
    pipe_cell_q  <= {pipe_cell_q[Latency-1:1], head.cell_id};
    pipe_place_q <= {pipe_place_q[Latency-1:1], reserve ? fill_place : place_q};
    pipe_beat_q  <= {pipe_beat_q[Latency-1:1], BeatIdxW'(sc_q >> 2)};
    pipe_lane_q  <= {pipe_lane_q[Latency-1:1], sc_q[1:0]};
    pipe_last_q  <= {pipe_last_q[Latency-1:1], symbol_end};
  end

  logic [NumCells-1:0] pipe_busy;

  always_comb begin
    pipe_busy = '0;
    for (int s = 1; s <= Latency; s++) begin
      if (pipe_valid_q[s]) pipe_busy[pipe_cell_q[s]] = 1'b1;
    end
  end

  // samples and phase index to the datapath
  sample_t [NumAntennas-1:0] sample_s1_q;
  sample_t [NumAntennas-1:0] sample_s2_q;
  logic [MaxLayers-1:0][PhaseIdxW-1:0] phase_idx_q;
  logic [MaxLayers-1:0][1:0] quadrant_q;
  logic [MaxLayers-1:0][29:0] trig_pair;

  always_ff @(posedge clk) begin
    sample_s1_q <= data.data;
    sample_s2_q <= sample_s1_q;
    for (int l = 0; l < MaxLayers; l++) begin
      phase_idx_q[l] <= PhaseIdxW'((phase[l] + AngleW'(1 << 11)) >> 12);
      quadrant_q[l]  <= phase_idx_q[l][PhaseIdxW-1-:2];
    end
  end

  weight_t [MaxLayers-1:0][NumAntennas-1:0] weight_s2;
  logic signed [WeightExpW-1:0] exponent_s2;
  logic [ScShiftW-1:0] scale_shift;

  assign {exponent_s2, weight_s2} = weight_word;
  assign scale_shift = (exponent_s2 > 6'sd4) ? '0 : ScShiftW'(7'sd4 - 7'(exponent_s2));

  sample_t [MaxLayers-1:0] result;

  for (genvar l = 0; l < MaxLayers; l++) begin : g_layer
    logic [14:0] table_low;
    logic [14:0] table_high;
    logic signed [TrigW-1:0] cosine;
    logic signed [TrigW-1:0] sine;

    ykp_ul_eq_sine u_sine (
        .clk  (clk),
        .index(phase_idx_q[l][9:0]),
        .value(trig_pair[l])
    );

    assign {table_high, table_low} = trig_pair[l];

    always_comb begin
      unique case (quadrant_q[l])
        2'd0: begin
          cosine = TrigW'(table_high);
          sine   = TrigW'(table_low);
        end
        2'd1: begin
          cosine = -TrigW'(table_low);
          sine   = TrigW'(table_high);
        end
        2'd2: begin
          cosine = -TrigW'(table_high);
          sine   = -TrigW'(table_low);
        end
        default: begin
          cosine = TrigW'(table_low);
          sine   = -TrigW'(table_high);
        end
      endcase
    end

    ykp_ul_eq_layer #(
        .ScaleShiftW(ScShiftW),
        .TrigW(TrigW)
    ) u_layer (
        .clk(clk),
        .sample(sample_s2_q),
        .weight(weight_s2[l]),
        .scale_shift(scale_shift),
        .cosine(cosine),
        .sine(sine),
        .symbol(result[l])
    );
  end

  // output bursts
  logic [NumCells-1:0] out_busy;

  ykp_ul_eq_out #(
      .Places(Places),
      .PlaceW(PlaceW),
      .BeatIdxW(BeatIdxW),
      .ByteOffsetW(ByteOffsetW)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .place_free(place_free),
      .fill_place(fill_place),
      .reserve(reserve),
      .reserve_cell(head.cell_id),
      .reserve_layers(head.layers),
      .reserve_beats(BeatIdxW'(chunk_len >> 2)),
      .addr_valid(addr_valid_q),
      .addr_place(addr_place_q),
      .addr_base(addr_base_q),
      .addr_offset(addr_offset_q),
      .reserve_item_last(symbol_q == symbol_count - 1'b1 && chunk_q == chunk_count(
          head.num_rb
      ) - 1'b1),
      .result_valid(pipe_valid_q[Latency]),
      .result_place(pipe_place_q[Latency]),
      .result_beat(pipe_beat_q[Latency]),
      .result_lane(pipe_lane_q[Latency]),
      .result_symbol_last(pipe_last_q[Latency]),
      .result(result),
      .abort(ctl.abort),
      .pipe_busy(pipe_busy),
      .busy(out_busy),
      .out(out)
  );

  // work held per cell
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.eq_busy[c] = pipe_busy[c] || out_busy[c];
      for (int e = 0; e < QueueDepth; e++) begin
        if (queue_valid_q[e] && queue_q[e].cell_id == cell_t'(c)) ctl.eq_busy[c] = 1'b1;
        if (slope_valid_q[e] && slope_cell_q[e] == cell_t'(c)) ctl.eq_busy[c] = 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{data.pass, data.last, weight.first, weight.last, item.valid, head, witem};

endmodule
