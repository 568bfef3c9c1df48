module ykp_ul_mmse
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Engines = 8
) (
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.mmse item,
    ykp_ul_chan_if.mmse chan,
    ykp_ul_weight_if.mmse weight,
    ykp_ul_gain_if.mmse gain,
    ykp_ul_ctl_if.mmse ctl
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned GainFracW = 22;
  localparam int unsigned GainSumW = 34;
  localparam int unsigned EngineW = $clog2(Engines);

  logic live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // item queue: layer count and cell of each item
  logic [QueueDepth-1:0] queue_valid_q;
  logic [QueueDepth-1:0][LayerCountW-1:0] queue_layers_q;
  cell_t [QueueDepth-1:0] queue_cell_q;
  logic [QueueDepth-1:0] queue_drop;
  logic queue_pop;

  for (genvar e = 0; e < QueueDepth; e++) begin : g_drop
    assign queue_drop[e] = queue_valid_q[e] && ctl.abort[queue_cell_q[e]];
  end

  assign item.mmse_ready = rst_n && live_q && !queue_valid_q[QueueDepth-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      logic [QueueDepth-1:0] keep;
      logic [QueueDepth-1:0] next_valid;
      keep = queue_valid_q & ~queue_drop;
      if (queue_pop) keep[0] = 1'b0;
      next_valid = '0;
      if (keep[0]) begin
        next_valid[0] = 1'b1;
        next_valid[1] = keep[1];
      end else if (keep[1]) begin
        next_valid[0] = 1'b1;
        queue_layers_q[0] <= queue_layers_q[1];
        queue_cell_q[0]   <= queue_cell_q[1];
      end
      if (item.fire) begin
        if (!next_valid[0]) begin
          next_valid[0] = 1'b1;
          queue_layers_q[0] <= item.item.layers;
          queue_cell_q[0]   <= item.item.cell_id;
        end else begin
          next_valid[1] = 1'b1;
          queue_layers_q[1] <= item.item.layers;
          queue_cell_q[1]   <= item.item.cell_id;
        end
      end
      queue_valid_q <= next_valid;
    end
  end

  // Jobs of the engines are handed out and collected in ring order. A mean job follows the last
  // group of an item and forms the reciprocal of the group count at once, but it takes the gain
  // sums only when the collection reaches it, so that they are complete.
  logic [Engines-1:0] job_valid_q;
  logic [Engines-1:0] job_mean_q;
  logic [Engines-1:0] job_started_q;
  logic [Engines-1:0] job_done_q;
  logic [Engines-1:0] job_dropped_q;
  cell_t [Engines-1:0] job_cell_q;
  logic [Engines-1:0] job_first_q;
  logic [Engines-1:0] job_last_q;
  logic [Engines-1:0][LayerCountW-1:0] job_layers_q;
  logic [EngineW-1:0] hand_ptr_q;
  logic [EngineW-1:0] collect_ptr_q;
  logic mean_owed_q;
  cell_t mean_cell_q;
  logic [LayerCountW-1:0] mean_layers_q;

  logic [Engines-1:0] core_idle;
  logic [Engines-1:0] core_done;
  logic [Engines-1:0] core_start;
  logic [Engines-1:0] core_flush;
  logic [Engines-1:0] core_mean_start;
  logic [Engines-1:0] core_mean_go;
  weight_t [Engines-1:0][MaxLayers-1:0][NumAntennas-1:0] core_weight;
  logic signed [Engines-1:0][WeightExpW-1:0] core_exponent;
  logic [Engines-1:0][MaxLayers-1:0][GainFracW:0] core_gain;
  logic [Engines-1:0][MaxLayers-1:0][GainW-1:0] core_mean;
  logic [MaxLayers-1:0][GainSumW-1:0] sum_q;
  logic pick_valid_q;
  logic pick_first_q;
  logic [LayerCountW-1:0] pick_layers_q;
  logic [MaxLayers-1:0][GainFracW:0] pick_gain_q;
  logic [Engines-1:0] mean_go_q;
  logic [ScW-1:0] hand_count_q;
  logic [ScW-1:0] mean_count_q;

  logic chan_drop;
  logic chan_take;
  logic hand_free;
  logic hand_mean;

  function automatic logic [EngineW-1:0] next_engine(input logic [EngineW-1:0] index);
    return (index == EngineW'(Engines - 1)) ? '0 : index + 1'b1;
  endfunction

  assign hand_free = !job_valid_q[hand_ptr_q];
  assign hand_mean = mean_owed_q && hand_free;
  assign chan_drop = ctl.abort[chan.cell_id];
  assign chan.ready = rst_n && live_q && (chan_drop ||
      (queue_valid_q[0] && !queue_drop[0] && hand_free && !mean_owed_q));
  assign chan_take = chan.valid && chan.ready && !chan_drop;
  assign queue_pop = chan_take && chan.last;

  // collection
  logic collect_valid;
  logic collect_mean;
  logic collect_ready;
  logic collect_group;
  logic collect_gain;
  logic collect_skip;
  logic weight_valid_q;
  logic gain_valid_q;

  assign collect_valid = job_valid_q[collect_ptr_q];
  assign collect_mean = job_mean_q[collect_ptr_q];
  assign collect_ready = job_done_q[collect_ptr_q] || core_done[collect_ptr_q];
  assign collect_skip = collect_valid && job_dropped_q[collect_ptr_q] &&
      (!job_started_q[collect_ptr_q] || core_idle[collect_ptr_q]);
  assign collect_group = collect_valid && !job_dropped_q[collect_ptr_q] && !collect_mean &&
      collect_ready && (!weight_valid_q || weight.ready);
  assign collect_gain = collect_valid && !job_dropped_q[collect_ptr_q] && collect_mean &&
      collect_ready && (!gain_valid_q || gain.ready);

  // The accepted beat reaches its engine one cycle later, so that no port drives the enables of
  // the engines' input registers.
  chan_t [NumAntennas-1:0][MaxLayers-1:0] beat_chan_q;
  logic [SigmaW-1:0] beat_sigma_q;
  logic signed [ScaleW-1:0] beat_scale_q;
  logic [LayerCountW-1:0] beat_layers_q;
  logic [Engines-1:0] start_q;

  always_ff @(posedge clk) begin
    beat_chan_q   <= chan.chan;
    beat_sigma_q  <= chan.sigma;
    beat_scale_q  <= chan.scale;
    beat_layers_q <= queue_layers_q[0];
    if (!rst_n) start_q <= '0;
    else start_q <= core_start;
  end

  for (genvar n = 0; n < Engines; n++) begin : g_engine
    assign core_start[n] = chan_take && hand_ptr_q == EngineW'(n);
    assign core_mean_start[n] = hand_mean && hand_ptr_q == EngineW'(n) && !ctl.abort[mean_cell_q];
    assign core_mean_go[n] = collect_valid && collect_mean && collect_ptr_q == EngineW'(n) &&
        !job_dropped_q[n];

    // The last group's gains are in the sums two cycles after its collection, which is the
    // earliest cycle in which the engine sees mean_go_q and takes the sums.
    always_ff @(posedge clk) begin
      if (!rst_n) mean_go_q[n] <= 1'b0;
      else mean_go_q[n] <= core_mean_go[n];
    end
    assign core_flush[n] = job_valid_q[n] && job_started_q[n] && ctl.abort[job_cell_q[n]];

    ykp_ul_mmse_core #(
        .GainFracW(GainFracW),
        .GainSumW (GainSumW)
    ) u_core (
        .clk(clk),
        .rst_n(rst_n),
        .flush(core_flush[n]),
        .start(start_q[n]),
        .chan(beat_chan_q),
        .sigma(beat_sigma_q),
        .scale(beat_scale_q),
        .layers(beat_layers_q),
        .idle(core_idle[n]),
        .done(core_done[n]),
        .weight(core_weight[n]),
        .exponent(core_exponent[n]),
        .gain(core_gain[n]),
        .mean_start(core_mean_start[n]),
        .mean_go(mean_go_q[n]),
        .mean_sum(sum_q),
        .mean_count(mean_count_q),
        .mean(core_mean[n])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_q <= '0;
      job_started_q <= '0;
      job_done_q <= '0;
      job_dropped_q <= '0;
      hand_ptr_q <= '0;
      collect_ptr_q <= '0;
      mean_owed_q <= 1'b0;
    end else begin
      // hand out a group, or the mean job that follows an item's last group
      if (chan_take) begin
        job_valid_q[hand_ptr_q] <= 1'b1;
        job_mean_q[hand_ptr_q] <= 1'b0;
        job_started_q[hand_ptr_q] <= 1'b1;
        job_done_q[hand_ptr_q] <= 1'b0;
        job_dropped_q[hand_ptr_q] <= 1'b0;
        job_cell_q[hand_ptr_q] <= chan.cell_id;
        job_first_q[hand_ptr_q] <= chan.first;
        job_last_q[hand_ptr_q] <= chan.last;
        job_layers_q[hand_ptr_q] <= queue_layers_q[0];
        hand_ptr_q <= next_engine(hand_ptr_q);
        hand_count_q <= chan.first ? ScW'(1) : hand_count_q + 1'b1;
        if (chan.last) begin
          mean_count_q  <= chan.first ? ScW'(1) : hand_count_q + 1'b1;
          mean_owed_q   <= 1'b1;
          mean_cell_q   <= chan.cell_id;
          mean_layers_q <= queue_layers_q[0];
        end
      end else if (hand_mean) begin
        job_valid_q[hand_ptr_q] <= 1'b1;
        job_mean_q[hand_ptr_q] <= 1'b1;
        job_started_q[hand_ptr_q] <= !ctl.abort[mean_cell_q];
        job_done_q[hand_ptr_q] <= 1'b0;
        job_dropped_q[hand_ptr_q] <= ctl.abort[mean_cell_q];
        job_cell_q[hand_ptr_q] <= mean_cell_q;
        job_layers_q[hand_ptr_q] <= mean_layers_q;
        hand_ptr_q <= next_engine(hand_ptr_q);
        mean_owed_q <= 1'b0;
      end

      for (int n = 0; n < Engines; n++) begin
        if (core_done[n]) job_done_q[n] <= 1'b1;
        if (job_valid_q[n] && ctl.abort[job_cell_q[n]]) job_dropped_q[n] <= 1'b1;
      end

      // collect in ring order
      if (collect_group || collect_gain || collect_skip) begin
        job_valid_q[collect_ptr_q] <= 1'b0;
        collect_ptr_q <= next_engine(collect_ptr_q);
      end
    end
  end

  // weights, gain sums and the mean gain out
  assign weight.valid = rst_n && weight_valid_q;
  assign gain.valid   = rst_n && gain_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_valid_q <= 1'b0;
      gain_valid_q <= 1'b0;
      sum_q <= '0;
      pick_valid_q <= 1'b0;
    end else begin
      // gains of a collected group, added to the item's sums in the next cycle
      pick_valid_q <= collect_group;
      if (collect_group) begin
        pick_first_q  <= job_first_q[collect_ptr_q];
        pick_layers_q <= job_layers_q[collect_ptr_q];
        pick_gain_q   <= core_gain[collect_ptr_q];
      end
      if (pick_valid_q) begin
        for (int l = 0; l < MaxLayers; l++) begin
          if (l >= int'(pick_layers_q)) sum_q[l] <= '0;
          else if (pick_first_q) sum_q[l] <= GainSumW'(pick_gain_q[l]);
          else sum_q[l] <= sum_q[l] + GainSumW'(pick_gain_q[l]);
        end
      end

      if (collect_group) begin
        weight_valid_q <= 1'b1;
        weight.weight <= core_weight[collect_ptr_q];
        weight.exponent <= core_exponent[collect_ptr_q];
        weight.first <= job_first_q[collect_ptr_q];
        weight.last <= job_last_q[collect_ptr_q];
        weight.cell_id <= job_cell_q[collect_ptr_q];
      end else if (weight.valid && weight.ready) begin
        weight_valid_q <= 1'b0;
      end
      if (collect_gain) begin
        gain_valid_q <= 1'b1;
        gain.cell_id <= job_cell_q[collect_ptr_q];
        for (int l = 0; l < MaxLayers; l++) begin
          gain.gain[l] <= (l < int'(job_layers_q[collect_ptr_q])) ? core_mean[collect_ptr_q][l] : '0;
        end
      end else if (gain.valid && gain.ready) begin
        gain_valid_q <= 1'b0;
      end

      // abort of a cell drops its outputs and a mean still owed
      if (weight_valid_q && ctl.abort[weight.cell_id] && !weight.ready) weight_valid_q <= 1'b0;
      if (gain_valid_q && ctl.abort[gain.cell_id] && !gain.ready) gain_valid_q <= 1'b0;
    end
  end

  // work held per cell
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.mmse_busy[c] = (weight_valid_q && weight.cell_id == cell_t'(c)) ||
          (gain_valid_q && gain.cell_id == cell_t'(c)) ||
          (mean_owed_q && mean_cell_q == cell_t'(c));
      for (int e = 0; e < QueueDepth; e++) begin
        if (queue_valid_q[e] && queue_cell_q[e] == cell_t'(c)) ctl.mmse_busy[c] = 1'b1;
      end
      for (int n = 0; n < Engines; n++) begin
        if (job_valid_q[n] && job_cell_q[n] == cell_t'(c)) ctl.mmse_busy[c] = 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{item.valid, item.item};

endmodule
