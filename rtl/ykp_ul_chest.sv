module ykp_ul_chest
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.chest item,
    ykp_ul_beat_if.dst dmrs,
    ykp_ul_ref_if.chest refseq,
    ykp_ul_chan_if.chest chan,
    ykp_ul_slope_if.chest slope,
    ykp_ul_est_if.chest est,
    ykp_ul_ctl_if.chest ctl
);

  localparam int unsigned PW = 18;
  localparam int unsigned CorrW = 48;
  localparam int unsigned ChanSlots = 16;
  localparam int unsigned ChanCountW = $clog2(ChanSlots + 1);
  localparam int unsigned SmallDepth = 2;
  localparam int unsigned SmallCountW = $clog2(SmallDepth + 1);

  typedef struct packed {
    logic [RbW-1:0] num_rb;
    logic [LayerCountW-1:0] layers;
    logic [SpacingW-1:0] spacing;
    logic [SmoothW-1:0] smooth;
    logic [MaxLayers-1:0] occ_neg;
    logic [MaxLayers-1:0][ShiftW-1:0] shift;
    logic [NoiseW-1:0] noise_floor;
  } chest_item_t;

  typedef enum logic [2:0] {
    ChestIdle,
    ChestRun1,
    ChestWait1,
    ChestRun2,
    ChestWait2,
    ChestRun3,
    ChestWait3
  } state_e;

  // item queue
  chest_item_t push_item;
  chest_item_t head_item;
  logic head_valid;
  cell_t head_cell;
  logic queue_pop;
  logic [NumCells-1:0] queue_busy;

  assign push_item = '{
          num_rb: item.item.num_rb,
          layers: item.item.layers,
          spacing: item.item.spacing,
          smooth: item.item.smooth,
          occ_neg: item.item.occ_neg,
          shift: item.item.shift,
          noise_floor: item.item.noise_floor
      };

  ykp_ul_item_queue #(
      .Width($bits(chest_item_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctl.abort),
      .push(item.fire),
      .push_cell(item.item.cell_id),
      .push_data(push_item),
      .push_ready(item.chest_ready),
      .pop(queue_pop),
      .head_valid(head_valid),
      .head_cell(head_cell),
      .head_data(head_item),
      .busy(queue_busy)
  );

  // item in progress
  state_e state_q;
  cell_t cell_q;
  logic [ScW-1:0] last_k_q;
  logic [ScW-1:0] groups_q;
  logic [ScW-1:0] last_group_q;
  logic [2:0] spacing_q;
  logic [1:0] centre_q;
  logic [2:0] shift_q;
  logic [LayerCountW-1:0] layers_q;
  logic [SmoothW-1:0] smooth_q;
  logic [MaxLayers-1:0] occ_q;
  logic [MaxLayers-1:0][ShiftW-1:0] cyclic_q;
  logic [NoiseW-1:0] floor_q;
  logic active;
  logic kill;
  logic load;
  logic clear_q;

  assign active = state_q != ChestIdle;
  assign kill   = active && ctl.abort[cell_q];

  function automatic logic [ScW-1:0] group_count(input logic [RbW-1:0] num_rb,
                                                 input logic [2:0] spacing);
    logic [ScW-1:0] rb;
    rb = ScW'(num_rb);
    unique case (spacing)
      3'd2: return (rb <<< 2) + (rb <<< 1);
      3'd3: return rb <<< 2;
      3'd4: return rb + (rb <<< 1);
      3'd6: return rb <<< 1;
      default: return (rb <<< 3) + (rb <<< 2);
    endcase
  endfunction

  function automatic logic [2:0] spacing_shift(input logic [2:0] spacing);
    unique case (spacing)
      3'd2: return 3'd2;
      3'd3: return 3'd3;
      3'd4: return 3'd4;
      3'd6: return 3'd5;
      default: return 3'd0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (load) begin
      cell_q <= head_cell;
      last_k_q <= subcarriers(head_item.num_rb) - 1'b1;
      groups_q <= group_count(head_item.num_rb, head_item.spacing);
      last_group_q <= group_count(head_item.num_rb, head_item.spacing) - 1'b1;
      spacing_q <= head_item.spacing;
      centre_q <= 2'((head_item.spacing - 3'd1) >> 1);
      shift_q <= spacing_shift(head_item.spacing);
      layers_q <= head_item.layers;
      smooth_q <= head_item.smooth;
      occ_q <= head_item.occ_neg;
      cyclic_q <= head_item.shift;
      floor_q <= head_item.noise_floor;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) clear_q <= 1'b0;
    else clear_q <= load;
  end

  // input join; the reference values wait in a small fifo, so that neither ready depends on the
  // other stream's valid
  typedef struct packed {
    cell_t cell_id;
    logic  last;
    ref_t  value;
  } ref_entry_t;

  ref_entry_t ref_push_entry;
  ref_entry_t ref_head;
  logic ref_push;
  logic ref_pop;
  logic ref_empty;
  logic ref_full;
  logic ref_drop;
  logic ref_ready;
  logic dmrs_drop;
  logic running;
  logic run_ok;
  logic credit;
  logic accept;
  logic [ScW-1:0] k_q;
  logic [2:0] kmod_q;
  logic pass_end;
  logic [1:0] pass_now;
  logic [NumCells-1:0][SmallCountW-1:0] ref_cells_q;

  assign ref_push_entry = '{cell_id: refseq.cell_id, last: refseq.last, value: refseq.value};
  assign ref_push = refseq.valid && !ref_full && !ctl.abort[refseq.cell_id];
  assign refseq.ready = !ref_full;

  ykp_fe_fifo #(
      .Width($bits(ref_entry_t)),
      .Depth(SmallDepth)
  ) u_ref_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(ref_push),
      .push_data(ref_push_entry),
      .pop(ref_pop),
      .pop_data(ref_head),
      .empty(ref_empty),
      .full(ref_full)
  );

  assign ref_drop = !ref_empty && ctl.abort[ref_head.cell_id];
  assign ref_ready = !ref_empty && !ctl.abort[ref_head.cell_id];
  assign dmrs_drop = ctl.abort[dmrs.cell_id];
  assign running = (state_q == ChestRun1) || (state_q == ChestRun2) || (state_q == ChestRun3);
  assign run_ok = running && !kill && credit && ref_ready;
  assign accept = run_ok && dmrs.valid && !dmrs_drop;
  assign dmrs.ready = run_ok || dmrs_drop;
  assign ref_pop = accept || ref_drop;
  assign pass_end = accept && (k_q == last_k_q);
  assign pass_now = (state_q == ChestRun1) ? 2'd1 : (state_q == ChestRun2) ? 2'd2 : 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      k_q <= '0;
      kmod_q <= '0;
    end else if (accept) begin
      if (pass_end) begin
        k_q <= '0;
        kmod_q <= '0;
      end else begin
        k_q <= k_q + 1'b1;
        kmod_q <= (kmod_q == spacing_q - 3'd1) ? '0 : kmod_q + 1'b1;
      end
    end
  end

  // front end: least squares, shifts and despreading
  logic front_valid;
  logic [1:0] front_pass;
  logic [ScW-1:0] front_group;
  logic [LayerW-1:0] front_layer;
  logic front_last;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] front_value;
  logic front_busy;

  ykp_ul_chest_front #(
      .PW(PW)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .spacing(spacing_q),
      .centre(centre_q),
      .shift(shift_q),
      .last_k(last_k_q),
      .last_group(last_group_q),
      .layers(layers_q),
      .cyclic_shift(cyclic_q),
      .occ_neg(occ_q),
      .in_valid(accept),
      .in_pass(pass_now),
      .in_data(dmrs.data),
      .in_ref(ref_head.value),
      .out_valid(front_valid),
      .out_pass(front_pass),
      .out_group(front_group),
      .out_layer(front_layer),
      .out_last(front_last),
      .out_value(front_value),
      .busy(front_busy)
  );

  // slope removal and the pass 1 correlation
  logic signed [MaxLayers-1:0][AngleW-1:0] theta_q;
  logic rotate_valid;
  logic [ScW-1:0] rotate_group;
  logic [LayerW-1:0] rotate_layer;
  logic rotate_last;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] rotate_value;
  logic signed [MaxLayers-1:0][1:0][CorrW-1:0] corr;
  logic corr_done;
  logic rotate_busy;

  ykp_ul_chest_rotate #(
      .PW(PW),
      .CorrW(CorrW)
  ) u_rotate (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .clear(clear_q),
      .layers(layers_q),
      .theta(theta_q),
      .in_valid(front_valid),
      .in_pass(front_pass),
      .in_group(front_group),
      .in_layer(front_layer),
      .in_last(front_last),
      .in_value(front_value),
      .out_valid(rotate_valid),
      .out_group(rotate_group),
      .out_layer(rotate_layer),
      .out_last(rotate_last),
      .out_value(rotate_value),
      .corr(corr),
      .corr_done(corr_done),
      .busy(rotate_busy)
  );

  // slope angle
  logic cordic_start;
  logic cordic_done;
  logic signed [MaxLayers-1:0][AngleW-1:0] step;
  logic cordic_busy;
  logic cordic_soon;

  assign cordic_start = corr_done && (state_q == ChestWait1);

  ykp_ul_chest_cordic #(
      .CorrW(CorrW)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .start(cordic_start),
      .spacing(spacing_q),
      .layers(layers_q),
      .corr(corr),
      .done(cordic_done),
      .soon(cordic_soon),
      .step(step),
      .busy(cordic_busy)
  );

  // smoothing
  logic smooth_valid;
  logic [ScW-1:0] smooth_group;
  logic [LayerW-1:0] smooth_layer;
  logic [3:0] smooth_count;
  logic [1:0] smooth_neighbours;
  logic smooth_last;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] smooth_value;
  logic signed [NumAntennas-1:0][1:0][PW-1:0] centre_value;
  logic smooth_busy;
  logic final_pass;

  // the smoothing and the chan values finish the last groups of an item while the next item's
  // pass 1 runs, so they keep parameters of their own from the start of pass 2 on
  logic enter_pass2;
  logic enter_pass3;
  logic tail_busy;
  logic tail_kill;
  logic final_q;
  cell_t tail_cell_q;
  logic [LayerCountW-1:0] tail_layers_q;
  logic [SmoothW-1:0] tail_smooth_q;
  logic [ScW-1:0] tail_last_group_q;
  logic tail_wide_q;

  assign final_pass = final_q;
  assign tail_kill  = ctl.abort[tail_cell_q];

  always_ff @(posedge clk) begin
    if (enter_pass2) begin
      tail_cell_q <= cell_q;
      tail_layers_q <= layers_q;
      tail_smooth_q <= smooth_q;
      tail_last_group_q <= last_group_q;
      tail_wide_q <= (spacing_q == 3'd3) || (spacing_q == 3'd6);
    end
  end

  ykp_ul_chest_smooth #(
      .PW(PW)
  ) u_smooth (
      .clk(clk),
      .rst_n(rst_n),
      .kill(tail_kill),
      .layers(tail_layers_q),
      .smooth(tail_smooth_q),
      .last_group(tail_last_group_q),
      .wide(tail_wide_q),
      .final_pass(final_pass),
      .in_valid(rotate_valid),
      .in_group(rotate_group),
      .in_layer(rotate_layer),
      .in_last(rotate_last),
      .in_value(rotate_value),
      .out_valid(smooth_valid),
      .out_group(smooth_group),
      .out_layer(smooth_layer),
      .out_count(smooth_count),
      .out_neighbours(smooth_neighbours),
      .out_last(smooth_last),
      .out_smooth(smooth_value),
      .out_centre(centre_value),
      .busy(smooth_busy)
  );

  // noise and power
  logic stats_done;
  logic stats_soon;
  logic [NoiseW-1:0] noise;
  logic [MaxLayers-1:0][PowerW-1:0] power;
  logic signed [ScaleW-1:0] scale;
  logic [SigmaW-1:0] sigma;
  logic stats_busy;

  ykp_ul_chest_stats #(
      .PW(PW)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .kill(kill),
      .clear(clear_q),
      .spacing(spacing_q),
      .layers(layers_q),
      .groups(groups_q),
      .noise_floor(floor_q),
      .in_valid(smooth_valid && !final_pass),
      .in_layer(smooth_layer),
      .in_count(smooth_count),
      .in_neighbours(smooth_neighbours),
      .in_last(smooth_last),
      .in_smooth(smooth_value),
      .in_centre(centre_value),
      .done(stats_done),
      .soon(stats_soon),
      .noise(noise),
      .power(power),
      .scale(scale),
      .sigma(sigma),
      .busy(stats_busy)
  );

  // pass of the groups being smoothed
  always_ff @(posedge clk) begin
    if (!rst_n || enter_pass2) final_q <= 1'b0;
    else if (enter_pass3) final_q <= 1'b1;
  end

  // slope results
  logic slope_ready_q;
  logic signed [MaxLayers-1:0][AngleW-1:0] step_q;
  logic signed [MaxLayers-1:0][AngleW-1:0] start_q;
  logic signed [MaxLayers-1:0][OffsetW-1:0] offset_q;

  function automatic logic signed [AngleW-1:0] times_spacing(input logic signed [AngleW-1:0] value,
                                                             input logic [2:0] factor);
    unique case (factor)
      3'd2: return value <<< 1;
      3'd3: return value + (value <<< 1);
      3'd4: return value <<< 2;
      3'd6: return (value <<< 1) + (value <<< 2);
      default: return value;
    endcase
  endfunction

  function automatic logic signed [OffsetW-1:0] to_offset(input logic signed [AngleW-1:0] value);
    logic signed [AngleW:0] rounded;
    rounded = -(((AngleW + 1)'(value) + (AngleW + 1)'(128)) >>> 8);
    if (rounded > (AngleW + 1)'(32767)) return OffsetW'(32767);
    return OffsetW'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (cordic_done) begin
      for (int l = 0; l < MaxLayers; l++) begin
        step_q[l]   <= -step[l];
        theta_q[l]  <= times_spacing(step[l], spacing_q);
        start_q[l]  <= (centre_q == 2'd2) ? (step[l] <<< 1) : (centre_q == 2'd1) ? step[l] : '0;
        offset_q[l] <= (LayerCountW'(l) < layers_q) ? to_offset(step[l]) : '0;
      end
    end
  end

  // outputs: slope, est and chan fifos
  typedef struct packed {
    cell_t cell_id;
    logic signed [MaxLayers-1:0][AngleW-1:0] start;
    logic signed [MaxLayers-1:0][AngleW-1:0] step;
  } slope_entry_t;

  typedef struct packed {
    cell_t cell_id;
    est_t  est;
  } est_entry_t;


  slope_entry_t slope_push_entry;
  slope_entry_t slope_head;
  est_entry_t est_push_entry;
  est_entry_t est_head;
  logic slope_push;
  logic slope_pop;
  logic slope_empty;
  logic slope_full;
  logic est_push;
  logic est_pop;
  logic est_empty;
  logic est_full;
  logic chan_push;
  logic chan_group_pushed;
  logic [NumCells-1:0][SmallCountW-1:0] slope_cells_q;
  logic [NumCells-1:0][SmallCountW-1:0] est_cells_q;
  logic [ChanCountW-1:0] chan_groups;
  logic [NumCells-1:0] chan_busy;

  logic slope_sent_q;

  assign slope_push = slope_ready_q && !slope_sent_q && !slope_full && !kill && active;
  assign slope_push_entry = '{cell_id: cell_q, start: start_q, step: step_q};

  ykp_fe_fifo #(
      .Width($bits(slope_entry_t)),
      .Depth(SmallDepth)
  ) u_slope_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(slope_push),
      .push_data(slope_push_entry),
      .pop(slope_pop),
      .pop_data(slope_head),
      .empty(slope_empty),
      .full(slope_full)
  );

  assign slope.valid = !slope_empty && !ctl.abort[slope_head.cell_id];
  assign slope.start = slope_head.start;
  assign slope.step = slope_head.step;
  assign slope.cell_id = slope_head.cell_id;
  assign slope_pop = (slope.valid && slope.ready) ||
      (!slope_empty && ctl.abort[slope_head.cell_id]);

  // noise and powers wait in the stats module until the est fifo has room
  logic est_ready_q;
  logic signed [ScaleW-1:0] scale_q;
  logic [SigmaW-1:0] sigma_q;
  est_t est_value_q;

  always_ff @(posedge clk) begin
    if (stats_done) begin
      est_value_q.noise <= noise;
      est_value_q.power <= power;
      est_value_q.offset <= offset_q;
      scale_q <= scale;
      sigma_q <= sigma;
    end
  end

  logic est_sent_q;

  assign est_push = est_ready_q && !est_sent_q && !est_full && !kill && active;
  assign est_push_entry = '{cell_id: cell_q, est: est_value_q};

  ykp_fe_fifo #(
      .Width($bits(est_entry_t)),
      .Depth(SmallDepth)
  ) u_est_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(est_push),
      .push_data(est_push_entry),
      .pop(est_pop),
      .pop_data(est_head),
      .empty(est_empty),
      .full(est_full)
  );

  assign est.valid = !est_empty && !ctl.abort[est_head.cell_id];
  assign est.est = est_head.est;
  assign est.cell_id = est_head.cell_id;
  assign est_pop = (est.valid && est.ready) || (!est_empty && ctl.abort[est_head.cell_id]);

  // channel of a group, one layer per beat of the smoothing output, shifted in one cycle and
  // rounded and saturated in the next
  localparam int unsigned WideW = PW + 17;

  logic chan_right_q;
  logic [3:0] chan_amount_q;

  always_ff @(posedge clk) begin
    if (stats_done) begin
      chan_right_q  <= scale >= 0;
      chan_amount_q <= (scale >= 0) ? 4'(scale) : 4'(-(scale + 6'sd1));
    end
  end

  function automatic logic signed [WideW-1:0] shift_chan(
      input logic signed [PW-1:0] value, input logic right, input logic [3:0] amount);
    if (right) return WideW'(value) >>> amount;
    return WideW'(value) <<< amount;
  endfunction

  function automatic logic signed [ChanW-1:0] to_chan(input logic signed [WideW-1:0] value,
                                                      input logic right);
    logic signed [WideW-1:0] wide;
    wide = right ? (value + WideW'(1)) >>> 1 : value;
    if (wide > WideW'(32767)) return ChanW'(32767);
    if (wide < -WideW'(32768)) return -ChanW'(32768);
    return ChanW'(wide);
  endfunction

  logic chan_shift_valid_q;
  logic [LayerW-1:0] chan_shift_layer_q;
  logic signed [NumAntennas-1:0][1:0][WideW-1:0] chan_shift_q;
  logic chan_shift_first_q;
  logic chan_shift_last_q;
  logic chan_push_q;
  logic [LayerW-1:0] chan_layer_q;
  chan_t [NumAntennas-1:0] chan_value_q;
  logic chan_first_q;
  logic chan_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n || tail_kill) begin
      chan_shift_valid_q <= 1'b0;
      chan_push_q <= 1'b0;
    end else begin
      chan_shift_valid_q <= smooth_valid && final_pass;
      chan_push_q <= chan_shift_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    chan_shift_layer_q <= smooth_layer;
    chan_shift_first_q <= smooth_group == '0;
    chan_shift_last_q  <= smooth_group == tail_last_group_q;
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        chan_shift_q[a][c] <= shift_chan(smooth_value[a][c], chan_right_q, chan_amount_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    chan_layer_q <= chan_shift_layer_q;
    chan_first_q <= chan_shift_first_q;
    chan_last_q  <= chan_shift_last_q;
    for (int a = 0; a < NumAntennas; a++) begin
      chan_value_q[a].i <= to_chan(chan_shift_q[a][0], chan_right_q);
      chan_value_q[a].q <= to_chan(chan_shift_q[a][1], chan_right_q);
    end
  end

  assign chan_push = chan_push_q && !tail_kill;
  assign tail_busy = smooth_busy || chan_shift_valid_q || chan_push_q;

  ykp_ul_chest_chan #(
      .Slots(ChanSlots)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctl.abort),
      .push(chan_push),
      .push_layer(chan_layer_q),
      .push_value(chan_value_q),
      .push_cell(tail_cell_q),
      .push_layers(tail_layers_q),
      .push_sigma(sigma_q),
      .push_scale(scale_q),
      .push_first(chan_first_q),
      .push_last(chan_last_q),
      .chan(chan),
      .groups(chan_groups),
      .group_pushed(chan_group_pushed),
      .busy(chan_busy)
  );

  // pass 3 takes the first beat of a group only if the chan fifo has room for every group begun
  logic [ScW-1:0] begun_q;
  logic [ScW-1:0] pushed_q;
  logic [  ScW:0] reserved;

  assign reserved = (ScW + 1)'(chan_groups) + (ScW + 1)'(begun_q - pushed_q);
  assign credit   = (state_q != ChestRun3) || (kmod_q != '0) || (reserved < (ScW + 1)'(ChanSlots));

  always_ff @(posedge clk) begin
    if (!rst_n || enter_pass3) begin
      begun_q  <= '0;
      pushed_q <= '0;
    end else begin
      if (accept && state_q == ChestRun3 && kmod_q == '0) begun_q <= begun_q + 1'b1;
      if (chan_group_pushed) pushed_q <= pushed_q + 1'b1;
    end
  end

  // sequence of passes; pass 2 waits until the previous item's last groups are smoothed
  logic item_end;
  logic pass2_go;
  logic pass3_go;

  assign item_end = (state_q == ChestWait3) && slope_sent_q && est_sent_q && !front_busy &&
      !rotate_busy && !stats_busy && !cordic_busy;

  // pass 2 starts up to 7 cycles before the slope is known, because its first value reaches the
  // slope removal at least 9 cycles after its first DMRS beat; the checker asserts the order
  assign pass2_go = (slope_ready_q || cordic_soon) && !tail_busy;
  assign enter_pass2 = (state_q == ChestWait1) && pass2_go && !kill;
  assign enter_pass3 = (state_q == ChestWait2) && pass3_go && !kill;
  // pass 3 starts up to 16 cycles before the scale is known, because its first chan value comes at
  // least 24 cycles after its first DMRS beat; the checker asserts the order
  assign pass3_go = (est_ready_q || stats_soon) && !front_busy && !rotate_busy && !smooth_busy;
  assign load = head_valid && ((state_q == ChestIdle) || kill || item_end);
  assign queue_pop = load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ChestIdle;
      slope_ready_q <= 1'b0;
      est_ready_q <= 1'b0;
      est_sent_q <= 1'b0;
      slope_sent_q <= 1'b0;
    end else if (load) begin
      state_q <= ChestRun1;
      slope_ready_q <= 1'b0;
      est_ready_q <= 1'b0;
      est_sent_q <= 1'b0;
      slope_sent_q <= 1'b0;
    end else if (kill) begin
      state_q <= ChestIdle;
    end else begin
      if (cordic_done) slope_ready_q <= 1'b1;
      if (stats_done) est_ready_q <= 1'b1;
      if (est_push) est_sent_q <= 1'b1;
      if (slope_push) slope_sent_q <= 1'b1;
      unique case (state_q)
        ChestRun1: if (pass_end) state_q <= ChestWait1;
        ChestWait1: if (pass2_go) state_q <= ChestRun2;
        ChestRun2: if (pass_end) state_q <= ChestWait2;
        ChestWait2: if (pass3_go) state_q <= ChestRun3;
        ChestRun3: if (pass_end) state_q <= ChestWait3;
        ChestWait3: if (item_end) state_q <= ChestIdle;
        default: ;
      endcase
    end
  end

  // fifo occupancy per cell
  function automatic logic [ChanCountW-1:0] count_step(input logic [ChanCountW-1:0] count,
                                                       input logic up, input logic down);
    return count + ChanCountW'(up) - ChanCountW'(down);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_cells_q <= '0;
      est_cells_q   <= '0;
      ref_cells_q   <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        slope_cells_q[c] <= SmallCountW'(count_step(
            ChanCountW'(slope_cells_q[c]),
            slope_push && cell_q == cell_t'(c),
            slope_pop && slope_head.cell_id == cell_t'(c)
        ));
        est_cells_q[c] <= SmallCountW'(count_step(
            ChanCountW'(est_cells_q[c]),
            est_push && cell_q == cell_t'(c),
            est_pop && est_head.cell_id == cell_t'(c)
        ));
        ref_cells_q[c] <= SmallCountW'(count_step(
            ChanCountW'(ref_cells_q[c]),
            ref_push && refseq.cell_id == cell_t'(c),
            ref_pop && !ref_empty && ref_head.cell_id == cell_t'(c)
        ));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.chest_busy[c] = queue_busy[c] || (active && cell_q == cell_t'(c)) ||
          (tail_busy && tail_cell_q == cell_t'(c)) ||
          (slope_cells_q[c] != '0) || (est_cells_q[c] != '0) || (ref_cells_q[c] != '0) ||
          chan_busy[c];
    end
  end

  logic unused_dmrs;
  assign unused_dmrs = ^{dmrs.pass, dmrs.last, ref_head.last};

endmodule
