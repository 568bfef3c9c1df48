// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_perf_mon
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  item_valid,
    input logic  item_ready,
    input item_t item,
    input logic  kill,
    input cell_t kill_cell,
    input slot_t kill_slot,

    input logic      fft_valid,
    input logic      fft_ready,
    input fft_done_t fft,
    input logic      cap_valid,
    input logic      cap_ready,
    input cap_evt_t  cap,

    input logic  buf_free,
    input cell_t buf_cell,
    input logic  slot_free,
    input cell_t slot_cell,
    input slot_t slot_index,

    input occ_cfg_t [NumCells-1:0][NumSlots-1:0] cfg,
    input logic     [NumCells-1:0][ WeightW-1:0] weight,
    input logic     [NumCells-1:0]               irq,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,

    input logic        arvalid,
    input logic        arready,
    input logic [ 0:0] arid,
    input logic        rvalid,
    input logic        rready,
    input logic        rlast,
    input logic [ 0:0] rid,
    input logic        awvalid,
    input logic        awready,
    input logic [ 0:0] awid,
    input logic        wvalid,
    input logic        wready,
    input logic        wlast,
    input logic [63:0] wdata,
    input logic        bvalid,
    input logic        bready,
    input logic [ 0:0] bid,

    // forward FFT queues and transform, for the abort triggers
    input logic [NumCells-1:0] fft_queued,
    input logic                fft_reading,
    input cell_t               fft_read_cell,
    input logic                fft_first_antenna,
    input logic [         1:0] fft_open,
    input cell_t               fft_write_cell
);

  localparam int unsigned Cells = NumCells;
  localparam int unsigned Slots = NumSlots;
  localparam int unsigned Antennas = NumAntennas;
  localparam logic [11:0] CellBase[Cells] = '{12'h100, 12'h200};

  typedef ykp_tb_pkg::rec_t rec_t;

  // one occasion as seen on the unit links
  typedef struct {
    bit              active;
    bit              cap_done;
    bit              ready;
    longint unsigned ready_seq;
    longint unsigned ready_cycle;
    longint unsigned cap_done_cycle;
    int unsigned     reps;
    int unsigned     reps_done;
    int unsigned     items_total;
    int unsigned     items_per_root;
    int unsigned     granted;
    int unsigned     lasts;
    bit              killed;
    longint unsigned kill_cycle;
    longint unsigned budget;
    int unsigned     late_items;
  } occ_t;

  // end of an occasion on the item link
  typedef struct {
    int unsigned     status;
    int unsigned     roots_done;
    bit              transforms_done;
    longint unsigned cycle;
  } link_end_t;

  // occasion whose records depend on timing
  typedef struct {
    bit              may_be_absent;
    int unsigned     status_mask;
    int unsigned     roots;
    int unsigned     exponent;
    bit              have_noise[64];
    longint unsigned noise[64];
  } relaxed_t;

  typedef struct {
    int unsigned cell_id;
    logic [11:0] offset;
    longint unsigned value;
  } reg_check_t;

  typedef struct {
    int unsigned     grants[Cells];
    int unsigned     quarters[Cells];
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    real             shortfall[Cells];
    longint unsigned worst_from[Cells];
    longint unsigned worst_to[Cells];
    int unsigned     worst_grants[Cells];
    int unsigned     longest_run[Cells];
    string           opening;
  } interval_t;

  // settings
  bit enabled;
  int unsigned grace;
  bit check_gaps;
  bit check_buffer_waits;
  bit share_checked[Cells];
  real share_limit[Cells];
  bit third_checked[Cells];
  bit budget_checked[Cells];
  longint unsigned abort_bound[Cells];
  bit abort_checked[Cells];
  bit latency_measured[Cells];
  bit join_checked[Cells];
  bit log_transforms;
  int unsigned join_bound[Cells];
  reg_check_t reg_checks[$];
  relaxed_t relaxed[int unsigned];

  // state
  longint unsigned cycle;
  occ_t occ[Cells][Slots];
  link_end_t link_end[int unsigned];
  longint unsigned ready_counter;
  int unsigned bufs_held[Cells];
  bit buf_owed[Cells][Slots];
  int unsigned eligible_age[Cells];
  longint unsigned last_item_cycle[Cells];
  bit backlog_before[Cells];

  // figures
  longint unsigned items[Cells];
  longint unsigned all_issued[Cells];
  longint unsigned all_issued_cycle[Cells];
  longint unsigned cap_done_count[Cells];
  longint unsigned cap_done_last[Cells];
  longint unsigned tokens[Cells];
  longint unsigned gap_cycles;
  longint unsigned reaction_cycles;
  longint unsigned reaction_longest;
  longint unsigned reaction_run;
  longint unsigned buffer_wait_cycles;
  longint unsigned busy_ready_cycles;
  longint unsigned first_gaps[$];
  longint unsigned spacing_max;
  longint unsigned spacing_min;
  longint unsigned spacing_long;
  longint unsigned spacing_count;
  longint unsigned spacing_total;
  longint unsigned previous_transfer;
  bit previous_transfer_valid;
  longint unsigned run_second;
  longint unsigned run_items;
  longint signed run_excess_total;
  longint signed run_excess_max;
  longint unsigned runs;

  // share over intervals where both cells are backlogged
  interval_t intervals[$];
  interval_t open_interval;
  bit interval_open;
  real prefix[Cells];
  real prefix_min[Cells];
  longint unsigned prefix_min_cycle[Cells];
  int unsigned prefix_min_count[Cells];
  int unsigned interval_count;
  int unsigned run_cell;
  int unsigned run_length;

  // wait of a cell that becomes eligible, in items of the other cell
  bit was_eligible[Cells];
  bit join_open[Cells];
  bit join_contended[Cells];
  int unsigned join_others[Cells];
  longint unsigned join_start[Cells];
  int unsigned joins[Cells];
  int unsigned join_worst[Cells];
  longint unsigned join_worst_cycle[Cells];

  // expiry figures
  longint unsigned expired_tokens[Cells];
  longint unsigned aborted_tokens[Cells];
  longint unsigned third_events[Cells];
  longint unsigned third_explained[Cells];
  int unsigned third_pending_key[Cells][$];
  longint unsigned third_pending_cycle[Cells][$];
  longint unsigned expiry_delay_max[Cells];
  longint unsigned expiry_delay_min[Cells];

  // abort
  int unsigned reads_out[Cells];
  int unsigned writes_out[Cells];
  longint unsigned last_response[Cells];
  longint unsigned abort_write[Cells];
  bit abort_open[Cells];
  longint unsigned abort_done_delay[Cells];
  int unsigned aborts_done[Cells];
  logic [Cells-1:0] irq_before;

  // records on the W channel
  rec_t w_record;
  int unsigned w_beat;
  int unsigned w_count[Cells];
  // highest sequence number written per cell; a record written again after an error response is
  // taken only once
  bit w_seen[Cells];
  logic [15:0] w_last_seq[Cells];
  int unsigned occasion_records[Cells];
  int unsigned patched[Cells];
  int unsigned absent[Cells];

  function automatic void clear_state();
    foreach (occ[c, s]) begin
      occ[c][s] = '{default: 0};
      buf_owed[c][s] = 0;
    end
    link_end.delete();
    ready_counter = 0;
    for (int c = 0; c < Cells; c++) begin
      bufs_held[c] = 0;
      eligible_age[c] = 0;
      last_item_cycle[c] = 0;
      backlog_before[c] = 0;
      reads_out[c] = 0;
      writes_out[c] = 0;
      last_response[c] = 0;
      abort_open[c] = 0;
      w_count[c] = 0;
      w_seen[c] = 0;
      was_eligible[c] = 0;
      join_open[c] = 0;
      third_pending_key[c].delete();
      third_pending_cycle[c].delete();
    end
    previous_transfer_valid = 0;
    interval_open = 0;
    w_beat = 0;
    irq_before = '0;
  endfunction

  initial begin
    enabled = 0;
    log_transforms = 0;
    grace = 16;
    check_gaps = 0;
    check_buffer_waits = 0;
    cycle = 0;
    gap_cycles = 0;
    reaction_cycles = 0;
    reaction_longest = 0;
    reaction_run = 0;
    buffer_wait_cycles = 0;
    busy_ready_cycles = 0;
    spacing_max = 0;
    spacing_min = 64'hFFFF_FFFF_FFFF_FFFF;
    spacing_long = 0;
    run_excess_total = 0;
    run_excess_max = 0;
    runs = 0;
    spacing_count = 0;
    spacing_total = 0;
    for (int c = 0; c < Cells; c++) begin
      share_checked[c] = 0;
      share_limit[c] = 0.0;
      third_checked[c] = 0;
      budget_checked[c] = 0;
      abort_checked[c] = 0;
      latency_measured[c] = 0;
      join_checked[c] = 0;
      join_bound[c] = 0;
      joins[c] = 0;
      join_worst[c] = 0;
      join_worst_cycle[c] = 0;
      occasion_records[c] = 0;
      abort_bound[c] = 0;
      items[c] = 0;
      all_issued[c] = 0;
      all_issued_cycle[c] = 0;
      cap_done_count[c] = 0;
      cap_done_last[c] = 0;
      tokens[c] = 0;
      expired_tokens[c] = 0;
      aborted_tokens[c] = 0;
      third_events[c] = 0;
      third_explained[c] = 0;
      expiry_delay_max[c] = 0;
      expiry_delay_min[c] = 64'hFFFF_FFFF_FFFF_FFFF;
      abort_done_delay[c] = 0;
      aborts_done[c] = 0;
      patched[c] = 0;
      absent[c] = 0;
    end
    clear_state();
  end

  function automatic int unsigned record_key(int unsigned cell_id, int unsigned subframe,
                                             int unsigned tag);
    return (cell_id << 24) | ((subframe & 16'hFFFF) << 8) | (tag & 8'hFF);
  endfunction

  function automatic int unsigned key_of(int unsigned cell_id, rec_t rec);
    return record_key(cell_id, rec[0][47:32], rec[0][55:48]);
  endfunction

  function automatic string key_text(int unsigned key);
    return
        $sformatf("cell %0d subframe %0d tag %0d", key >> 24, (key >> 8) & 16'hFFFF, key & 8'hFF);
  endfunction

  // PERF lines of run.txt
  function automatic bit add_config(string text);
    string word;
    int unsigned cell_id;
    int unsigned value;
    int unsigned subframe;
    int unsigned tag;
    int unsigned position;
    int unsigned flag;
    int unsigned mask;
    int unsigned roots;
    int unsigned exponent;
    longint unsigned wide;
    logic [11:0] offset;
    int unsigned key;
    real limit;
    if ($sscanf(text, "PERF %s", word) != 1) return 0;
    enabled = 1;
    if (word == "TRACK") return 1;
    if (word == "GAPS") begin
      if ($sscanf(text, "PERF GAPS %d %d", value, flag) != 2) return 0;
      grace = value;
      check_gaps = 1;
      check_buffer_waits = flag != 0;
      return 1;
    end
    if (word == "SHARE") begin
      if ($sscanf(text, "PERF SHARE %d %f", cell_id, limit) != 2 || cell_id >= Cells) return 0;
      share_checked[cell_id] = 1;
      share_limit[cell_id]   = limit;
      return 1;
    end
    if (word == "REG") begin
      reg_check_t entry;
      if ($sscanf(text, "PERF REG %d %h %d", cell_id, offset, wide) != 3 || cell_id >= Cells)
        return 0;
      entry.cell_id = cell_id;
      entry.offset  = offset;
      entry.value   = wide;
      reg_checks.push_back(entry);
      return 1;
    end
    if (word == "LATENCY") begin
      if ($sscanf(text, "PERF LATENCY %d", cell_id) != 1 || cell_id >= Cells) return 0;
      latency_measured[cell_id] = 1;
      return 1;
    end
    if (word == "TRANSFORMS") begin
      log_transforms = 1;
      return 1;
    end
    if (word == "JOIN") begin
      if ($sscanf(text, "PERF JOIN %d %d", cell_id, value) != 2 || cell_id >= Cells) return 0;
      join_checked[cell_id] = 1;
      join_bound[cell_id]   = value;
      return 1;
    end
    if (word == "THIRD") begin
      if ($sscanf(text, "PERF THIRD %d", cell_id) != 1 || cell_id >= Cells) return 0;
      third_checked[cell_id] = 1;
      return 1;
    end
    if (word == "BUDGET") begin
      if ($sscanf(text, "PERF BUDGET %d", cell_id) != 1 || cell_id >= Cells) return 0;
      budget_checked[cell_id] = 1;
      return 1;
    end
    if (word == "ABORT") begin
      if ($sscanf(text, "PERF ABORT %d %d", cell_id, wide) != 2 || cell_id >= Cells) return 0;
      abort_checked[cell_id] = 1;
      abort_bound[cell_id]   = wide;
      return 1;
    end
    if (word == "RELAX") begin
      relaxed_t entry;
      if ($sscanf(
              text,
              "PERF RELAX %d %d %d %d %h %d %d",
              cell_id,
              subframe,
              tag,
              flag,
              mask,
              roots,
              exponent
          ) != 7 || cell_id >= Cells)
        return 0;
      entry.may_be_absent = flag != 0;
      entry.status_mask = mask;
      entry.roots = roots;
      entry.exponent = exponent;
      for (int k = 0; k < 64; k++) begin
        entry.have_noise[k] = 0;
        entry.noise[k] = 0;
      end
      relaxed[record_key(cell_id, subframe, tag)] = entry;
      return 1;
    end
    if (word == "NOISE") begin
      if ($sscanf(text, "PERF NOISE %d %d %d %d %d", cell_id, subframe, tag, position, wide) != 5)
        return 0;
      key = record_key(cell_id, subframe, tag);
      if (!relaxed.exists(key) || position >= 64) return 0;
      relaxed[key].have_noise[position] = 1;
      relaxed[key].noise[position] = wide;
      return 1;
    end
    return 0;
  endfunction

  // scheduler view rebuilt from the links
  function automatic bit backlog(int c);
    foreach (occ[c][s]) begin
      if (occ[c][s].active && occ[c][s].ready && !occ[c][s].killed &&
          occ[c][s].granted < occ[c][s].items_total)
        return 1;
    end
    return 0;
  endfunction

  function automatic int head_slot(int c);
    int best = -1;
    foreach (occ[c][s]) begin
      if (occ[c][s].active && occ[c][s].ready && !occ[c][s].killed &&
          occ[c][s].granted < occ[c][s].items_total) begin
        if (best < 0 || occ[c][s].ready_seq < occ[c][best].ready_seq) best = s;
      end
    end
    return best;
  endfunction

  function automatic bit eligible(int c);
    int s = head_slot(c);
    if (s < 0) return 0;
    if (occ[c][s].granted % occ[c][s].items_per_root != 0) return 1;
    return bufs_held[c] < NumPdpBufs;
  endfunction

  function automatic int unsigned weight_of(int c);
    return weight[c] == 0 ? 1 : int'(weight[c]);
  endfunction

  function automatic void open_occasion(int c, int s);
    occ[c][s] = '{default: 0};
    occ[c][s].active = 1;
    occ[c][s].reps = cfg[c][s].two_reps ? 2 : 1;
    occ[c][s].items_per_root = Antennas * occ[c][s].reps;
    occ[c][s].items_total = cfg[c][s].root_count * occ[c][s].items_per_root;
    occ[c][s].budget = cfg[c][s].budget;
  endfunction

  function automatic int unsigned queued_others(int c, int skip);
    int unsigned count = 0;
    foreach (occ[c][s]) begin
      if (s != skip && occ[c][s].active && occ[c][s].ready && !occ[c][s].killed &&
          occ[c][s].granted < occ[c][s].items_total)
        count++;
    end
    return count;
  endfunction

  function automatic void check_ready(int c, int s);
    int oldest;
    if (occ[c][s].ready || !occ[c][s].cap_done || occ[c][s].reps_done < occ[c][s].reps) return;
    if (third_checked[c] && queued_others(c, s) >= 2) begin
      oldest = head_slot(c);
      third_events[c]++;
      third_pending_key[c].push_back(oldest);
      third_pending_cycle[c].push_back(cycle);
    end
    occ[c][s].ready = 1;
    occ[c][s].ready_seq = ready_counter++;
    occ[c][s].ready_cycle = cycle;
  endfunction

  // a run of transfers under a continuous backlog takes M/2 cycles an item from its second
  // transfer on; the first spacing is left out because the first item waits for its root
  function automatic void close_run();
    longint signed excess;
    if (!previous_transfer_valid || run_items < 3) return;
    excess = longint'(previous_transfer - run_second) - longint'((run_items - 2) * (FftLong / 2));
    run_excess_total += excess;
    if (excess > run_excess_max) run_excess_max = excess;
    runs++;
  endfunction

  // grants while both cells are backlogged
  function automatic void close_interval();
    if (!interval_open) return;
    intervals.push_back(open_interval);
    interval_open = 0;
  endfunction

  function automatic void count_grant(int c, int unsigned quarters);
    real total;
    real part;
    if (!interval_open) begin
      open_interval = '{default: 0, opening: ""};
      open_interval.first_cycle = cycle;
      for (int k = 0; k < Cells; k++) begin
        prefix[k] = 0.0;
        prefix_min[k] = 0.0;
        prefix_min_cycle[k] = cycle;
        prefix_min_count[k] = 0;
        open_interval.shortfall[k] = 0.0;
      end
      run_cell = c;
      run_length = 0;
      interval_count = 0;
      interval_open = 1;
    end
    if (open_interval.opening.len() < 12)
      open_interval.opening = {open_interval.opening, c == 0 ? "A" : "B"};
    open_interval.grants[c]++;
    interval_count++;
    open_interval.quarters[c] += quarters;
    open_interval.last_cycle = cycle;
    if (run_cell == c) run_length++;
    else begin
      run_cell   = c;
      run_length = 1;
    end
    if (run_length > open_interval.longest_run[c]) open_interval.longest_run[c] = run_length;
    total = 0.0;
    for (int k = 0; k < Cells; k++) total += weight_of(k);
    for (int k = 0; k < Cells; k++) begin
      part = weight_of(k) / total;
      prefix[k] += part * quarters / 4.0;
      if (k == c) prefix[k] -= quarters / 4.0;
      if (prefix[k] - prefix_min[k] > open_interval.shortfall[k]) begin
        open_interval.shortfall[k] = prefix[k] - prefix_min[k];
        open_interval.worst_from[k] = prefix_min_cycle[k];
        open_interval.worst_to[k] = cycle;
        open_interval.worst_grants[k] = interval_count - prefix_min_count[k];
      end
      if (prefix[k] < prefix_min[k]) begin
        prefix_min[k] = prefix[k];
        prefix_min_cycle[k] = cycle;
        prefix_min_count[k] = interval_count;
      end
    end
  endfunction

  // the end token of an occasion
  function automatic void end_occasion(int c, int s, int unsigned status);
    int unsigned key = record_key(c, cfg[c][s].start_subframe, cfg[c][s].tag);
    link_end_t entry;
    longint unsigned delay;
    entry.status = status;
    entry.roots_done = occ[c][s].lasts;
    entry.transforms_done = occ[c][s].reps_done >= occ[c][s].reps;
    entry.cycle = cycle;
    link_end[key] = entry;
    tokens[c]++;
    if (status == StatusExpired) begin
      expired_tokens[c]++;
      if (budget_checked[c]) begin
        if (!occ[c][s].cap_done) begin
          ykp_tb_pkg::check_fail($sformatf("%s expired with no capture end seen", key_text(key)));
        end else begin
          delay = cycle - occ[c][s].cap_done_cycle;
          if (delay > expiry_delay_max[c]) expiry_delay_max[c] = delay;
          if (delay < expiry_delay_min[c]) expiry_delay_min[c] = delay;
          ykp_tb_pkg::check_true($sformatf(
                                 "%s expired %0d cycles after its capture end, budget %0d",
                                 key_text(
                                     key
                                 ),
                                 delay,
                                 occ[c][s].budget
                                 ), delay >= occ[c][s].budget && delay <= occ[c][s].budget + 2048);
          ykp_tb_pkg::check_true(
              $sformatf(
              "%s: %0d items accepted after the budget ran out", key_text(key), occ[c][s].late_items
              ), occ[c][s].late_items <= 1);
        end
      end
      if (third_checked[c]) begin
        bit found = 0;
        foreach (third_pending_key[c][k]) begin
          if (third_pending_key[c][k] == s) begin
            ykp_tb_pkg::check_true($sformatf(
                                   "%s expired %0d cycles after a third occasion became ready",
                                   key_text(
                                       key
                                   ),
                                   cycle - third_pending_cycle[c][k]
                                   ), cycle - third_pending_cycle[c][k] <= 2048);
            third_pending_key[c].delete(k);
            third_pending_cycle[c].delete(k);
            third_explained[c]++;
            found = 1;
            break;
          end
        end
        if (!found) begin
          ykp_tb_pkg::check_fail($sformatf("%s expired with no third ready occasion", key_text(key)
                                 ));
        end
      end
    end
    if (status == StatusAborted) aborted_tokens[c]++;
    if (occ[c][s].granted % occ[c][s].items_per_root != 0) buf_owed[c][s] = 1;
    occ[c][s].active = 0;
  endfunction

  // report records as the block writes them; occasions whose records depend on timing
  // have their expected records trimmed here, before the write response reaches the scoreboard
  function automatic void patch_expected(int unsigned c, rec_t rec);
    int unsigned n = w_count[c];
    int unsigned key = key_of(c, rec);
    int unsigned other;
    int unsigned removed = 0;
    int unsigned roots;
    int unsigned status;
    int unsigned detections;
    longint unsigned noise;
    bit noise_known;
    rec_t expected;
    rec_t mask;

    if (ykp_tb_pkg::scoreboard == null) return;

    // relaxed occasions that never started leave no record
    while (n < ykp_tb_pkg::scoreboard.expect_list[c].record.size()) begin
      other = key_of(c, ykp_tb_pkg::scoreboard.expect_list[c].record[n]);
      if (other == key || !relaxed.exists(other) || !relaxed[other].may_be_absent) break;
      if (link_end.exists(other)) break;
      while (n < ykp_tb_pkg::scoreboard.expect_list[c].record.size() && key_of(
          c, ykp_tb_pkg::scoreboard.expect_list[c].record[n]
      ) == other) begin
        ykp_tb_pkg::scoreboard.expect_list[c].record.delete(n);
        ykp_tb_pkg::scoreboard.expect_list[c].mask.delete(n);
        ykp_tb_pkg::scoreboard.expect_list[c].line.delete(n);
        removed++;
      end
      absent[c]++;
      $display("perf: %s left no record", key_text(other));
    end

    if (relaxed.exists(key) && rec[0][7:0] == 8'd2) begin
      roots  = rec[1][14:8];
      status = rec[1][2:0];
      ykp_tb_pkg::check_true($sformatf("%s summary status %0d allowed", key_text(key), status),
                             relaxed[key].status_mask[status]);
      if (!link_end.exists(key)) begin
        ykp_tb_pkg::check_fail($sformatf(
                               "%s summary with no end token on the item link", key_text(key)));
      end else begin
        ykp_tb_pkg::check_equal($sformatf("%s roots completed against the item link", key_text(key)
                                ), roots, link_end[key].roots_done);
        ykp_tb_pkg::check_equal($sformatf("%s summary status against its end token", key_text(key)),
                                status, link_end[key].status);
      end
      ykp_tb_pkg::check_true($sformatf(
                             "%s roots completed %0d within the root count %0d",
                             key_text(
                                 key
                             ),
                             roots,
                             relaxed[key].roots
                             ),
                             roots <= relaxed[key].roots && (status == StatusOk ?
                             roots == relaxed[key].roots : roots < relaxed[key].roots));

      // detections of roots that did not complete are not expected
      while (n < ykp_tb_pkg::scoreboard.expect_list[c].record.size()) begin
        expected = ykp_tb_pkg::scoreboard.expect_list[c].record[n];
        if (key_of(c, expected) != key || expected[0][7:0] != 8'd1 || expected[1][13:8] < roots)
          break;
        ykp_tb_pkg::scoreboard.expect_list[c].record.delete(n);
        ykp_tb_pkg::scoreboard.expect_list[c].mask.delete(n);
        ykp_tb_pkg::scoreboard.expect_list[c].line.delete(n);
        removed++;
      end

      if (n < ykp_tb_pkg::scoreboard.expect_list[c].record.size() && key_of(
              c, ykp_tb_pkg::scoreboard.expect_list[c].record[n]
          ) == key && ykp_tb_pkg::scoreboard.expect_list[c].record[n][0][7:0] == 8'd2) begin
        detections = 0;
        foreach (ykp_tb_pkg::scoreboard.expect_list[c].record[k]) begin
          expected = ykp_tb_pkg::scoreboard.expect_list[c].record[k];
          if (key_of(c, expected) == key && expected[0][7:0] == 8'd1) detections++;
        end
        noise = 0;
        noise_known = 1;
        for (int unsigned k = 0; k < roots; k++) begin
          if (!relaxed[key].have_noise[k]) noise_known = 0;
          else if (relaxed[key].noise[k] > noise) noise = relaxed[key].noise[k];
        end
        expected = ykp_tb_pkg::scoreboard.expect_list[c].record[n];
        mask = ykp_tb_pkg::scoreboard.expect_list[c].mask[n];
        expected[1][2:0] = status;
        expected[1][14:8] = roots;
        expected[1][22:16] = detections;
        if (roots != relaxed[key].roots) begin
          expected[2][31:0] = noise;
          if (!noise_known) mask[2][31:0] = '0;
          // the exponent of an occasion with no completed root is not given by the model
          if (roots == 0) mask[2][37:32] = '0;
          else expected[2][37:32] = relaxed[key].exponent;
        end
        ykp_tb_pkg::scoreboard.expect_list[c].record[n] = expected;
        ykp_tb_pkg::scoreboard.expect_list[c].mask[n]   = mask;
        patched[c]++;
        $display("perf: %s summary status %0d, %0d of %0d roots completed, %0d detections expected",
                 key_text(key), status, roots, relaxed[key].roots, detections);
      end else begin
        ykp_tb_pkg::check_fail($sformatf(
                               "%s: no summary left in the expected records", key_text(key)));
      end
    end

    // later records move up in the sequence
    if (removed != 0) begin
      for (int unsigned k = n; k < ykp_tb_pkg::scoreboard.expect_list[c].record.size(); k++) begin
        ykp_tb_pkg::scoreboard.expect_list[c].record[k][0][31:16] -= 16'(removed);
      end
    end
    w_count[c]++;
  endfunction

  function automatic bit first_write(int c, logic [15:0] seq);
    if (w_seen[c] && (seq - w_last_seq[c]) >= 16'h8000) return 0;
    if (w_seen[c] && seq == w_last_seq[c]) return 0;
    w_seen[c] = 1;
    w_last_seq[c] = seq;
    return 1;
  endfunction

  // a job of the cell waits in the forward FFT's queue while the transform reads the other cell's
  function automatic bit fft_queued_behind(int c);
    return fft_queued[c] && fft_reading && fft_read_cell != cell_t'(c);
  endfunction

  // the transform has just started a job of the cell while it still writes the other cell's
  function automatic bit fft_started(int c);
    return fft_reading && fft_read_cell == cell_t'(c) && fft_first_antenna && fft_open == 2'd2 &&
        fft_write_cell != cell_t'(c);
  endfunction

  // abort of a cell may start once it has a read and a write outstanding and an item in the IFFT
  function automatic bit abort_ready(int c);
    return reads_out[c] != 0 && writes_out[c] != 0 && cycle - last_item_cycle[c] < 512 &&
        items[c] != 0;
  endfunction

  always @(posedge clk) begin
    bit transfer;
    bit any_eligible_old;
    bit any_eligible;
    bit any_backlog;
    bit both;
    int c;
    int s;
    longint unsigned spacing;

    cycle++;
    if (!rst_n) begin
      clear_state();
    end else if (enabled) begin
      transfer = item_valid && item_ready;

      // bubbles at the correlator input
      // A gap is a cycle with item.ready high, no transfer and a cell whose next item has been
      // eligible for at least the grace, which leaves out the scheduler's reaction to a new
      // occasion or a returned buffer. Eligibility is rebuilt from the links, not read from the
      // scheduler: an occasion with its CapDone and every transform done, items left, and a free
      // PDP buffer when its next item starts a root.
      any_eligible_old = 0;
      any_eligible = 0;
      any_backlog = 0;
      for (int k = 0; k < Cells; k++) begin
        if (eligible(k)) begin
          any_eligible = 1;
          if (eligible_age[k] >= grace) any_eligible_old = 1;
        end
        if (backlog(k)) any_backlog = 1;
      end
      if (item_ready && !transfer) begin
        if (any_eligible_old) begin
          gap_cycles++;
          if (first_gaps.size() < 8) first_gaps.push_back(cycle);
        end else if (any_eligible) begin
          reaction_cycles++;
        end else if (any_backlog) begin
          buffer_wait_cycles++;
        end
      end
      if (item_ready && !transfer && any_eligible && !any_eligible_old) reaction_run++;
      else reaction_run = 0;
      if (reaction_run > reaction_longest) reaction_longest = reaction_run;
      for (int k = 0; k < Cells; k++) begin
        if (eligible(k)) eligible_age[k]++;
        else eligible_age[k] = 0;
      end

      // a cell joins when it becomes eligible; its wait counts the other cell's items
      for (int k = 0; k < Cells; k++) begin
        if (eligible(k) && !was_eligible[k] && !join_open[k]) begin
          join_open[k] = 1;
          join_others[k] = 0;
          join_contended[k] = backlog(1 - k);
          join_start[k] = cycle;
        end
        was_eligible[k] = eligible(k);
      end

      // spacing is measured between transfers with a backlog in every cycle between them
      if (!any_backlog) begin
        close_run();
        previous_transfer_valid = 0;
      end

      both = backlog(0) && backlog(1);
      if (!both) close_interval();

      // item link
      if (transfer && item.kind == ItemIfft) begin
        c = item.cell_id;
        s = item.slot;
        items[c]++;
        if (join_open[1-c]) join_others[1-c]++;
        if (join_open[c]) begin
          join_open[c] = 0;
          if (join_contended[c]) begin
            joins[c]++;
            if (join_others[c] > join_worst[c]) begin
              join_worst[c] = join_others[c];
              join_worst_cycle[c] = join_start[c];
            end
            if (join_checked[c]) begin
              ykp_tb_pkg::check_true($sformatf(
                                     "cell %0d eligible at cycle %0d: first item after %0d items of the other cell, bound %0d",
                                     c,
                                     join_start[c],
                                     join_others[c],
                                     join_bound[c]
                                     ), join_others[c] <= join_bound[c]);
            end
          end
        end
        if (previous_transfer_valid) begin
          spacing = cycle - previous_transfer;
          if (spacing > spacing_max) spacing_max = spacing;
          if (spacing < spacing_min) spacing_min = spacing;
          if (spacing > FftLong / 2) spacing_long++;
          spacing_total += spacing;
          spacing_count++;
        end
        if (!previous_transfer_valid) run_items = 0;
        run_items++;
        if (run_items == 2) run_second = cycle;
        previous_transfer = cycle;
        previous_transfer_valid = 1;
        last_item_cycle[c] = cycle;
        if (both) count_grant(c, item.short_seq ? CostShort : CostLong);
        if (!occ[c][s].active || !occ[c][s].ready) begin
          ykp_tb_pkg::check_fail($sformatf(
                                 "item of cell %0d slot %0d root %0d before its occasion was ready",
                                 c,
                                 s,
                                 item.root_pos
                                 ));
        end else begin
          occ[c][s].granted++;
          if (item.last) occ[c][s].lasts++;
          if (occ[c][s].granted == occ[c][s].items_total) begin
            all_issued[c]++;
            all_issued_cycle[c] = cycle;
          end
          if (occ[c][s].cap_done && cycle > occ[c][s].cap_done_cycle + occ[c][s].budget + 2)
            occ[c][s].late_items++;
        end
        if (item.first) bufs_held[c]++;
      end
      if (transfer && item.kind == ItemEnd) begin
        c = item.cell_id;
        s = item.slot;
        end_occasion(c, s, item.status);
      end
      if (kill) begin
        occ[kill_cell][kill_slot].killed = 1;
        occ[kill_cell][kill_slot].kill_cycle = cycle;
      end

      // transforms and capture ends
      if (cap_valid && cap_ready && cap.kind == CapDone) begin
        c = cap.cell_id;
        s = cap.slot;
        if (!occ[c][s].active) open_occasion(c, s);
        occ[c][s].cap_done = 1;
        occ[c][s].cap_done_cycle = cycle;
        cap_done_count[c]++;
        cap_done_last[c] = cycle;
        check_ready(c, s);
      end
      if (fft_valid && fft_ready) begin
        c = fft.cell_id;
        s = fft.slot;
        if (log_transforms) $display("perf: cell %0d slot %0d repetition %0d transform done at cycle %0d", c, s, fft.rep, cycle);
        if (!occ[c][s].active) open_occasion(c, s);
        occ[c][s].reps_done++;
        check_ready(c, s);
      end

      // buffers
      if (buf_free) begin
        if (bufs_held[buf_cell] == 0) begin
          ykp_tb_pkg::check_fail($sformatf("cell %0d PDP buffer returned with none held", buf_cell
                                 ));
        end else begin
          bufs_held[buf_cell]--;
        end
      end
      if (slot_free && buf_owed[slot_cell][slot_index]) begin
        buf_owed[slot_cell][slot_index] = 0;
        if (bufs_held[slot_cell] != 0) bufs_held[slot_cell]--;
      end
    end

    // outstanding AXI traffic per cell and abort completion
    if (!rst_n) begin
      for (int k = 0; k < Cells; k++) begin
        reads_out[k]  = 0;
        writes_out[k] = 0;
      end
    end else begin
      if (arvalid && arready) reads_out[arid]++;
      if (rvalid && rready) begin
        last_response[rid] = cycle;
        if (rlast && reads_out[rid] != 0) reads_out[rid]--;
      end
      if (awvalid && awready) writes_out[awid]++;
      if (bvalid && bready) begin
        last_response[bid] = cycle;
        if (writes_out[bid] != 0) writes_out[bid]--;
      end
      for (int k = 0; k < Cells; k++) begin
        if (psel && penable && pready && pwrite && paddr == CellBase[k] && pwdata[1]) begin
          if (!abort_open[k]) begin
            abort_open[k]  = 1;
            abort_write[k] = cycle;
            if (log_transforms) $display("perf: cell %0d abort written at cycle %0d", k, cycle);
          end
        end
        if (abort_open[k] && irq[k] && !irq_before[k]) begin
          longint unsigned since;
          since = abort_write[k] > last_response[k] ? abort_write[k] : last_response[k];
          abort_open[k] = 0;
          aborts_done[k]++;
          abort_done_delay[k] = cycle - since;
          $display(
              "perf: cell %0d abort done %0d cycles after the abort write, %0d after the later of it and the last AXI response; %0d reads and %0d writes outstanding",
              k, cycle - abort_write[k], cycle - since, reads_out[k], writes_out[k]);
          if (abort_checked[k]) begin
            ykp_tb_pkg::check_true($sformatf(
                                   "cell %0d abort done %0d cycles after the later of the abort write and the last AXI response, bound %0d",
                                   k,
                                   cycle - since,
                                   abort_bound[k]
                                   ), cycle - since <= abort_bound[k]);
            ykp_tb_pkg::check_true($sformatf(
                                   "cell %0d abort done with %0d reads and %0d writes outstanding",
                                   k,
                                   reads_out[k],
                                   writes_out[k]
                                   ), reads_out[k] == 0 && writes_out[k] == 0);
          end
        end
      end
      irq_before = irq;

      // records, complete on W before their response
      if (wvalid && wready) begin
        if (w_beat < ykp_tb_pkg::RecWords) w_record[w_beat] = wdata;
        w_beat++;
        if (wlast) begin
          if (enabled && first_write(int'(w_record[0][9]), w_record[0][31:16])) begin
            if (w_record[0][7:0] == 8'd1 || w_record[0][7:0] == 8'd2)
              occasion_records[w_record[0][9]]++;
            patch_expected(int'(w_record[0][9]), w_record);
          end
          w_beat = 0;
        end
      end
    end
  end

  // closing figures and checks, called by the bench before its closing line
  function automatic void final_report();
    real worst;
    int unsigned total_grants[Cells];
    if (!enabled) return;
    close_interval();
    close_run();
    previous_transfer_valid = 0;
    $display("perf: items accepted cell 0 %0d, cell 1 %0d; end tokens %0d and %0d", items[0],
             items[1], tokens[0], tokens[1]);
    $display(
        "perf: spacing of accepted items under a continuous backlog: %0d pairs, mean %0.1f, smallest %0d, largest %0d cycles, %0d above %0d",
        spacing_count, spacing_count == 0 ? 0.0 : real'(spacing_total) / spacing_count,
        spacing_count == 0 ? 0 : spacing_min, spacing_max, spacing_long, FftLong / 2);
    $display(
        "perf: correlator ready with no transfer: %0d gap cycles (eligible item waiting over %0d cycles), %0d reaction cycles (longest run %0d), %0d cycles waiting for a PDP buffer",
        gap_cycles, grace, reaction_cycles, reaction_longest, buffer_wait_cycles);
    $display(
        "perf: %0d runs of items under a continuous backlog, cycles beyond %0d an item after the second transfer: %0d in all, at most %0d in one run",
        runs, FftLong / 2, run_excess_total, run_excess_max);
    foreach (first_gaps[k]) $display("perf: gap at cycle %0d", first_gaps[k]);
    if (check_gaps) begin
      ykp_tb_pkg::check_equal("gap cycles between accepted items", gap_cycles, 0);
      ykp_tb_pkg::check_true(
          $sformatf(
          "items under a continuous backlog %0d cycles late at most in one run", run_excess_max),
          run_excess_max <= 0);
      if (check_buffer_waits)
        ykp_tb_pkg::check_equal("cycles waiting for a PDP buffer", buffer_wait_cycles, 0);
      ykp_tb_pkg::check_true("items were accepted", items[0] + items[1] != 0);
    end
    // every detection and summary of a measured cell has its latency taken
    begin
      int unsigned expected_count = 0;
      for (int c = 0; c < Cells; c++)
      if (latency_measured[c]) expected_count += occasion_records[c];
      if (expected_count != 0 || ykp_tb_pkg::scoreboard.latency_count != 0) begin
        ykp_tb_pkg::check_equal("records with a measured latency",
                                ykp_tb_pkg::scoreboard.latency_count, expected_count);
        $display("perf: latency of %0d records, largest %0d cycles, bound %0d",
                 ykp_tb_pkg::scoreboard.latency_count, ykp_tb_pkg::scoreboard.latency_max,
                 ykp_tb_pkg::scoreboard.latency_bound);
      end
    end
    for (int c = 0; c < Cells; c++) begin
      total_grants[c] = 0;
      worst = 0.0;
      foreach (intervals[k]) begin
        total_grants[c] += intervals[k].grants[c];
        if (intervals[k].shortfall[c] > worst) worst = intervals[k].shortfall[c];
      end
      if (intervals.size() != 0) begin
        $display(
            "perf: cell %0d over %0d intervals with both cells backlogged: %0d grants, worst shortfall below its share %0.2f quanta",
            c, intervals.size(), total_grants[c], worst);
      end
      if (share_checked[c]) begin
        ykp_tb_pkg::check_true($sformatf("cell %0d had intervals with both cells backlogged", c),
                               intervals.size() != 0 && total_grants[c] != 0);
        ykp_tb_pkg::check_true(
            $sformatf("cell %0d shortfall %0.2f quanta within %0.2f", c, worst, share_limit[c]),
            worst <= share_limit[c] + 1e-9);
      end
    end
    for (int c = 0; c < Cells; c++) begin
      int worst = -1;
      foreach (intervals[k]) begin
        if (worst < 0 || intervals[k].shortfall[c] > intervals[worst].shortfall[c]) worst = k;
      end
      if (worst >= 0 && intervals[worst].worst_grants[c] != 0) begin
        $display(
            "perf: cell %0d worst window in interval %0d: %0d grants after the grant at cycle %0d, up to cycle %0d",
            c, worst, intervals[worst].worst_grants[c], intervals[worst].worst_from[c],
            intervals[worst].worst_to[c]);
      end
    end
    foreach (intervals[k]) begin
      if (k < 12 || k == intervals.size() - 1) begin
        $display(
            "perf: interval %0d cycles %0d to %0d, opening %s: grants %0d and %0d (share of cell 1 %0.3f), longest runs %0d and %0d, shortfalls %0.2f and %0.2f",
            k, intervals[k].first_cycle, intervals[k].last_cycle, intervals[k].opening,
            intervals[k].grants[0], intervals[k].grants[1],
            real'(intervals[k].quarters[1]) / (intervals[k].quarters[0] + intervals[k].quarters[1]),
            intervals[k].longest_run[0], intervals[k].longest_run[1], intervals[k].shortfall[0],
            intervals[k].shortfall[1]);
      end
    end
    for (int c = 0; c < Cells; c++) begin
      if (expired_tokens[c] != 0 || aborted_tokens[c] != 0 || third_checked[c] || budget_checked[c])
        $display(
            "perf: cell %0d: %0d expired and %0d aborted end tokens",
            c,
            expired_tokens[c],
            aborted_tokens[c]
        );
      if (joins[c] != 0 || join_checked[c])
        $display(
            "perf: cell %0d joined %0d times while the other cell had work, at most %0d items of the other cell before its first (join at cycle %0d)",
            c,
            joins[c],
            join_worst[c],
            join_worst_cycle[c]
        );
      if (join_checked[c])
        ykp_tb_pkg::check_true($sformatf("cell %0d joined while the other cell had work", c),
                               joins[c] != 0);
      if (budget_checked[c]) begin
        ykp_tb_pkg::check_true($sformatf("cell %0d had budget expiries", c),
                               expired_tokens[c] != 0);
        if (expired_tokens[c] != 0)
          $display(
              "perf: cell %0d expiry %0d to %0d cycles after the capture end",
              c,
              expiry_delay_min[c],
              expiry_delay_max[c]
          );
      end
      if (third_checked[c]) begin
        $display("perf: cell %0d: %0d third ready occasions, %0d expiries explained by them", c,
                 third_events[c], third_explained[c]);
        ykp_tb_pkg::check_true($sformatf("cell %0d had third ready occasions", c),
                               third_events[c] != 0);
        ykp_tb_pkg::check_equal($sformatf("cell %0d third ready occasions without expiry", c),
                                third_pending_key[c].size(), 0);
      end
      if (abort_checked[c]) begin
        ykp_tb_pkg::check_true($sformatf("cell %0d abort completed", c), aborts_done[c] != 0);
        ykp_tb_pkg::check_true($sformatf("cell %0d abort left open", c), !abort_open[c]);
      end
      if (patched[c] != 0 || absent[c] != 0)
        $display(
            "perf: cell %0d: %0d summaries of timing-dependent occasions checked, %0d occasions left no record",
            c,
            patched[c],
            absent[c]
        );
    end
  endfunction

endmodule

bind ykp_top ykp_tb_perf_mon u_perf_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .item_valid(work_item.valid),
    .item_ready(work_item.ready),
    .item      (work_item.item),
    .kill      (work_item.kill),
    .kill_cell (work_item.kill_cell),
    .kill_slot (work_item.kill_slot),
    .fft_valid (fft_done.valid),
    .fft_ready (fft_done.ready),
    .fft       (fft_done.done),
    .cap_valid (cap_evt.valid),
    .cap_ready (cap_evt.ready),
    .cap       (cap_evt.evt),
    .buf_free  (recycle.buf_free),
    .buf_cell  (recycle.buf_cell),
    .slot_free (recycle.slot_free),
    .slot_cell (recycle.slot_cell),
    .slot_index(recycle.slot_index),
    .cfg       (slot.cfg),
    .weight    (sched_ctl.weight),
    .irq       (irq),
    .psel      (s_apb_psel),
    .penable   (s_apb_penable),
    .pwrite    (s_apb_pwrite),
    .pready    (s_apb_pready),
    .paddr     (s_apb_paddr),
    .pwdata    (s_apb_pwdata),
    .arvalid   (m_axi_arvalid),
    .arready   (m_axi_arready),
    .arid      (m_axi_arid),
    .rvalid    (m_axi_rvalid),
    .rready    (m_axi_rready),
    .rlast     (m_axi_rlast),
    .rid       (m_axi_rid),
    .awvalid   (m_axi_awvalid),
    .awready   (m_axi_awready),
    .awid      (m_axi_awid),
    .wvalid    (m_axi_wvalid),
    .wready    (m_axi_wready),
    .wlast     (m_axi_wlast),
    .wdata     (m_axi_wdata),
    .bvalid    (m_axi_bvalid),
    .bready    (m_axi_bready),
    .bid       (m_axi_bid),
    .fft_queued(~u_fft.u_queue.queue_empty),
    .fft_reading(u_fft.seq_q != 2'd0),
    .fft_read_cell(u_fft.job_q.cell_id),
    .fft_first_antenna(u_fft.antenna_q == '0),
    .fft_open(u_fft.open_jobs),
    .fft_write_cell(u_fft.wctx_q.cell_id)
);
