module ykp_ul_mmse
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

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned GainFracW = 22;
  localparam int unsigned GainSumW = 34;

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

  // group in work, its weights and the item's gain sums
  logic core_idle;
  logic core_done;
  logic core_start;
  logic core_flush;
  logic mean_start;
  weight_t [MaxLayers-1:0][NumAntennas-1:0] core_weight;
  logic signed [WeightExpW-1:0] core_exponent;
  logic [MaxLayers-1:0][GainFracW:0] core_gain;
  logic [MaxLayers-1:0][GainW-1:0] core_mean;

  logic group_busy_q;
  logic group_mean_q;
  cell_t group_cell_q;
  logic group_first_q;
  logic group_last_q;
  logic [LayerCountW-1:0] group_layers_q;
  logic [MaxLayers-1:0][GainSumW-1:0] sum_q;
  logic [ScW-1:0] count_q;
  logic mean_pending_q;
  cell_t mean_cell_q;
  logic [LayerCountW-1:0] mean_layers_q;

  logic chan_drop;
  logic chan_take;

  assign chan_drop = ctl.abort[chan.cell_id];
  assign chan.ready = rst_n && live_q && (chan_drop || (queue_valid_q[0] && !queue_drop[0] && core_idle &&
      !group_busy_q && !mean_pending_q && !weight.valid));
  assign chan_take = chan.valid && chan.ready && !chan_drop;
  assign queue_pop = chan_take && chan.last;
  assign core_start = chan_take;
  assign core_flush = group_busy_q && ctl.abort[group_cell_q];
  assign mean_start = mean_pending_q && core_idle && !group_busy_q && !gain.valid &&
      !ctl.abort[mean_cell_q];

  ykp_ul_mmse_core #(
      .GainFracW(GainFracW),
      .GainSumW (GainSumW)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .flush(core_flush),
      .start(core_start),
      .chan(chan.chan),
      .sigma(chan.sigma),
      .scale(chan.scale),
      .layers(queue_layers_q[0]),
      .idle(core_idle),
      .done(core_done),
      .weight(core_weight),
      .exponent(core_exponent),
      .gain(core_gain),
      .mean_start(mean_start),
      .mean_sum(sum_q),
      .mean_count(count_q),
      .mean(core_mean)
  );

  // weights out
  logic weight_valid_q;
  logic gain_valid_q;

  assign weight.valid = rst_n && weight_valid_q;
  assign gain.valid   = rst_n && gain_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_busy_q <= 1'b0;
      group_mean_q <= 1'b0;
      mean_pending_q <= 1'b0;
      weight_valid_q <= 1'b0;
      gain_valid_q <= 1'b0;
      count_q <= '0;
      sum_q <= '0;
    end else begin
      if (chan_take) begin
        group_busy_q   <= 1'b1;
        group_cell_q   <= chan.cell_id;
        group_first_q  <= chan.first;
        group_last_q   <= chan.last;
        group_layers_q <= queue_layers_q[0];
        if (chan.first) begin
          count_q <= '0;
          sum_q   <= '0;
        end
      end

      // a finished group adds its gains to the item's sums
      if (core_done && group_busy_q && !group_mean_q) begin
        group_busy_q <= 1'b0;
        weight_valid_q <= 1'b1;
        weight.weight <= core_weight;
        weight.exponent <= core_exponent;
        weight.first <= group_first_q;
        weight.last <= group_last_q;
        weight.cell_id <= group_cell_q;
        count_q <= count_q + 1'b1;
        for (int l = 0; l < MaxLayers; l++) begin
          if (l < int'(group_layers_q)) sum_q[l] <= sum_q[l] + GainSumW'(core_gain[l]);
        end
        if (group_last_q) begin
          mean_pending_q <= 1'b1;
          mean_cell_q <= group_cell_q;
          mean_layers_q <= group_layers_q;
        end
      end else if (weight.valid && weight.ready) begin
        weight_valid_q <= 1'b0;
      end

      // mean gain of the item once its last group is done
      if (mean_start) begin
        group_busy_q <= 1'b1;
        group_mean_q <= 1'b1;
      end
      if (core_done && group_mean_q) begin
        group_busy_q   <= 1'b0;
        group_mean_q   <= 1'b0;
        mean_pending_q <= 1'b0;
        gain_valid_q   <= 1'b1;
        gain.cell_id   <= mean_cell_q;
        for (int l = 0; l < MaxLayers; l++) begin
          gain.gain[l] <= (l < int'(mean_layers_q)) ? core_mean[l] : '0;
        end
      end else if (gain.valid && gain.ready) begin
        gain_valid_q <= 1'b0;
      end

      // abort of a cell drops its group, weights, sums and mean
      if (core_flush) begin
        group_busy_q <= 1'b0;
        group_mean_q <= 1'b0;
      end
      if (weight_valid_q && ctl.abort[weight.cell_id] && !(weight.valid && weight.ready)) begin
        weight_valid_q <= 1'b0;
      end
      if (gain_valid_q && ctl.abort[gain.cell_id]) gain_valid_q <= 1'b0;
      if (mean_pending_q && ctl.abort[mean_cell_q]) mean_pending_q <= 1'b0;
    end
  end

  // work held per cell
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.mmse_busy[c] = (group_busy_q && group_cell_q == cell_t'(c)) ||
          (weight_valid_q && weight.cell_id == cell_t'(c)) ||
          (gain_valid_q && gain.cell_id == cell_t'(c)) ||
          (mean_pending_q && mean_cell_q == cell_t'(c));
      for (int e = 0; e < QueueDepth; e++) begin
        if (queue_valid_q[e] && queue_cell_q[e] == cell_t'(c)) ctl.mmse_busy[c] = 1'b1;
      end
    end
  end

  logic unused;
  assign unused = ^{item.valid, item.item};

endmodule
