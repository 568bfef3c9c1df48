// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_errors;

  import ykp_tb_pkg::*;

  localparam int unsigned NumLanes = 4;
  localparam int unsigned SubframeSamples = 30720;
  localparam logic [11:0] CellBase[NumCells] = '{12'h100, 12'h200};

  // register offsets within a cell block
  localparam logic [11:0] RegCtrl = 12'h00;
  localparam logic [11:0] RegStatus = 12'h04;
  localparam logic [11:0] RegIrqStatus = 12'h08;
  localparam logic [11:0] RegIrqEnable = 12'h0C;
  localparam logic [11:0] RegDringBaseLo = 12'h10;
  localparam logic [11:0] RegDringBaseHi = 12'h14;
  localparam logic [11:0] RegDringLog2 = 12'h18;
  localparam logic [11:0] RegDringProd = 12'h1C;
  localparam logic [11:0] RegDringCons = 12'h20;
  localparam logic [11:0] RegRringBaseLo = 12'h24;
  localparam logic [11:0] RegRringBaseHi = 12'h28;
  localparam logic [11:0] RegRringLog2 = 12'h2C;
  localparam logic [11:0] RegRringWr = 12'h30;
  localparam logic [11:0] RegRringRd = 12'h34;
  localparam logic [11:0] RegThreshA = 12'h38;
  localparam logic [11:0] RegBudget = 12'h48;
  localparam logic [11:0] RegSubframe = 12'h50;
  localparam logic [11:0] RegCntDropped = 12'h54;
  localparam logic [11:0] RegCntOverrun = 12'h58;
  localparam logic [11:0] RegCntDescError = 12'h5C;
  localparam logic [11:0] RegCntRptError = 12'h60;
  localparam logic [11:0] RegCntStreamError = 12'h64;
  localparam logic [11:0] RegCntExpired = 12'h68;
  localparam logic [11:0] RegLaneErrors = 12'h010;

  // record types and summary status
  localparam int unsigned RecDetection = 1;
  localparam int unsigned RecSummary = 2;
  localparam int unsigned RecDescError = 3;
  localparam int unsigned StatusIncomplete = 3;

  // IRQ_STATUS bits
  localparam int unsigned IrqWritten = 0;
  localparam int unsigned IrqDescError = 1;
  localparam int unsigned IrqReadError = 2;
  localparam int unsigned IrqWriteError = 3;
  localparam int unsigned IrqDropped = 4;
  localparam int unsigned IrqAbortDone = 6;
  localparam int unsigned IrqStreamError = 7;

  // host script command kinds, as tb numbers them
  localparam int CmdWriteKind = 0;
  localparam int CmdStreamKind = 2;

  localparam rec_t ErrorMask = {
    64'hFFFF_FFFF_FFFF_FFFF,
    64'hFFFF_FFFF_FFFF_FFFF,
    64'h0000_0000_00FF_FFFF,
    64'h00FF_FFFF_FFFF_03FF
  };

  // end checks
  int unsigned end_consumed[NumCells];
  bit end_read_error[NumCells];
  bit end_enabled[NumCells];
  bit end_drops_wanted[NumCells];
  bit end_drops_allowed[NumCells];
  int unsigned end_stream_errors[NumCells];
  int unsigned end_subframe[NumCells];
  bit end_subframe_known;
  int unsigned end_lane_errors[NumLanes];

  // descriptor rings of the case
  logic [39:0] dring_base[NumCells];
  int unsigned dring_log2[NumCells];
  int unsigned desc_count[NumCells];
  bit script_enables[NumCells];

  ykp_tb_rng rng;

  initial rng = new(1);

  // A read of IRQ_STATUS returns the register of its setup cycle, so irq in that cycle is
  // compared with the enabled bits of the data read.
  bit irq_check_on;
  logic [7:0] irq_enable_seen[NumCells];
  bit irq_read_open[NumCells];
  logic irq_at_setup[NumCells];
  int unsigned irq_reads_checked;

  initial begin
    irq_check_on = 0;
    irq_reads_checked = 0;
    for (int c = 0; c < NumCells; c++) irq_enable_seen[c] = '0;
  end

  always @(posedge tb.clk) begin
    if (!tb.rst_n) begin
      for (int c = 0; c < NumCells; c++) begin
        irq_enable_seen[c] = '0;
        irq_read_open[c]   = 0;
      end
    end else if (tb.apb_psel) begin
      for (int c = 0; c < NumCells; c++) begin
        if (tb.apb_paddr == CellBase[c] + RegIrqStatus && !tb.apb_pwrite) begin
          if (!tb.apb_penable) begin
            irq_read_open[c] = 1;
            irq_at_setup[c]  = tb.irq[c];
          end else if (irq_read_open[c] && tb.apb_pready) begin
            irq_read_open[c] = 0;
            if (irq_check_on) begin
              irq_reads_checked++;
              check_equal($sformatf(
                          "irq[%0d] with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h",
                          c,
                          tb.apb_prdata[7:0],
                          irq_enable_seen[c]
                          ), irq_at_setup[c], |(tb.apb_prdata[7:0] & irq_enable_seen[c]));
            end
          end
        end
        if (tb.apb_paddr == CellBase[c] + RegIrqEnable && tb.apb_pwrite && tb.apb_penable &&
            tb.apb_pready && tb.apb_pstrb[0])
          irq_enable_seen[c] = tb.apb_pwdata[7:0];
      end
    end
  end

  // AXI burst progress
  int unsigned r_beats_open;
  int unsigned w_beats_open;
  int unsigned aw_accepted;
  int unsigned w_bursts_done;
  int unsigned ar_accepted;
  longint unsigned axi_valid_cycles;

  initial begin
    r_beats_open = 0;
    w_beats_open = 0;
    aw_accepted = 0;
    w_bursts_done = 0;
    ar_accepted = 0;
    axi_valid_cycles = 0;
  end

  always @(posedge tb.clk) begin
    if (!tb.rst_n) begin
      r_beats_open  = 0;
      w_beats_open  = 0;
      aw_accepted   = 0;
      w_bursts_done = 0;
      ar_accepted   = 0;
    end else begin
      if (tb.axi_arvalid && tb.axi_arready) ar_accepted++;
      if (tb.axi_rvalid && tb.axi_rready) r_beats_open = tb.axi_rlast ? 0 : r_beats_open + 1;
      if (tb.axi_awvalid && tb.axi_awready) aw_accepted++;
      if (tb.axi_wvalid && tb.axi_wready) begin
        if (tb.axi_wlast) begin
          w_beats_open = 0;
          w_bursts_done++;
        end else begin
          w_beats_open++;
        end
      end
      if (tb.axi_arvalid || tb.axi_awvalid || tb.axi_wvalid) axi_valid_cycles++;
    end
  end

  // write and irq edges
  longint unsigned abort_edge[NumCells];
  longint unsigned clear_edge[NumCells];
  longint unsigned irq_rise_edge[NumCells];
  bit irq_rose[NumCells];
  logic [NumCells-1:0] irq_before;

  initial begin
    irq_before = '0;
    for (int c = 0; c < NumCells; c++) begin
      abort_edge[c] = 0;
      clear_edge[c] = 0;
      irq_rise_edge[c] = 0;
      irq_rose[c] = 0;
    end
  end

  // An edge is numbered by tb.cycle as read at it. A write that completes at edge e takes
  // effect there, and irq seen high before edge i was set at edge i - 1.
  always @(posedge tb.clk) begin
    if (tb.rst_n) begin
      for (int c = 0; c < NumCells; c++) begin
        if (tb.apb_psel && tb.apb_penable && tb.apb_pready && tb.apb_pwrite && tb.apb_pstrb[0])
        begin
          if (tb.apb_paddr == CellBase[c] + RegCtrl && tb.apb_pwdata[1]) abort_edge[c] = tb.cycle;
          if (tb.apb_paddr == CellBase[c] + RegIrqStatus) clear_edge[c] = tb.cycle;
        end
        if (tb.irq[c] && !irq_before[c] && !irq_rose[c]) begin
          irq_rose[c] = 1;
          irq_rise_edge[c] = tb.cycle - 1;
        end
      end
    end
    irq_before = tb.irq;
  end

  // helpers

  task automatic reg_check(input logic [11:0] address, input logic [31:0] expected,
                           input string what, input logic [31:0] mask = 32'hFFFF_FFFF);
    tb.reg_expect(address, expected, mask, what);
  endtask

  task automatic reg_get(input logic [11:0] address, output logic [31:0] data);
    tb.reg_read(address, data);
  endtask

  function automatic logic [63:0] desc_word0(logic [15:0] start, logic [19:0] offset,
                                             logic [15:0] cp, logic [9:0] ncs);
    return {2'b00, ncs, cp, offset, start};
  endfunction

  function automatic logic [63:0] desc_word1(logic [7:0] tag, logic [6:0] roots, logic [3:0] reps,
                                             logic [3:0] fft, logic [7:0] ratio, logic [31:0] freq);
    return {tag, 1'b0, roots, reps, fft, ratio, freq};
  endfunction

  // invalid descriptor (ratio 20)
  task automatic put_invalid_desc(int cell_id, int unsigned index, logic [7:0] tag,
                                  output logic [63:0] word0, output logic [63:0] word1);
    logic [39:0] address;
    address = dring_base[cell_id] + 40'(256 * (index % (1 << dring_log2[cell_id])));
    word0   = desc_word0(16'(index + 3), 20'd0, 16'd3168, 10'd13);
    word1   = desc_word1(tag, 7'd1, 4'd1, 4'd10, 8'd20, 32'h0);
    tb.u_mem.write_word(address, word0);
    tb.u_mem.write_word(address + 8, word1);
    tb.u_mem.write_word(address + 16, 64'h81);
    for (int w = 3; w < 18; w++) tb.u_mem.write_word(address + 40'(8 * w), 64'h0);
  endtask

  function automatic void expect_error_record(int cell_id, int unsigned seq, int unsigned index,
                                              logic [63:0] word0, logic [63:0] word1,
                                              logic [7:0] code);
    rec_t rec;
    rec[0] = {
      8'h00, word1[63:56], word0[15:0], 16'(seq), 6'b0, 1'(cell_id), 1'b0, 8'(RecDescError)
    };
    rec[1] = {40'h0, 16'(index), code};
    rec[2] = word0;
    rec[3] = word1;
    scoreboard.expect_list[cell_id].record.push_back(rec);
    scoreboard.expect_list[cell_id].mask.push_back(ErrorMask);
    scoreboard.expect_list[cell_id].line.push_back(0);
  endfunction

  function automatic void clear_expected();
    for (int c = 0; c < NumCells; c++) begin
      scoreboard.expect_list[c].record.delete();
      scoreboard.expect_list[c].mask.delete();
      scoreboard.expect_list[c].line.delete();
    end
  endfunction

  task automatic program_rings(int cell_id, logic [39:0] dbase, int unsigned dlog2,
                               logic [39:0] rbase, int unsigned rlog2);
    dring_base[cell_id] = dbase;
    dring_log2[cell_id] = dlog2;
    tb.reg_write(CellBase[cell_id] + RegDringBaseLo, dbase[31:0]);
    tb.reg_write(CellBase[cell_id] + RegDringBaseHi, 32'(dbase[39:32]));
    tb.reg_write(CellBase[cell_id] + RegDringLog2, dlog2);
    tb.reg_write(CellBase[cell_id] + RegRringBaseLo, rbase[31:0]);
    tb.reg_write(CellBase[cell_id] + RegRringBaseHi, 32'(rbase[39:32]));
    tb.reg_write(CellBase[cell_id] + RegRringLog2, rlog2);
  endtask

  // register poll with time-out
  task automatic wait_register(input logic [11:0] address, input logic [31:0] value,
                               input logic [31:0] mask, input int unsigned limit,
                               output bit reached);
    logic [31:0] data;
    longint unsigned started = tb.cycle;
    reached = 0;
    while (tb.cycle - started < limit) begin
      tb.reg_read(address, data);
      if ((data & mask) == (value & mask)) begin
        reached = 1;
        break;
      end
      repeat (8) @(posedge tb.clk);
    end
  endtask

  function automatic int count_type(int cell_id, int unsigned rec_type);
    int count = 0;
    foreach (scoreboard.expect_list[cell_id].record[k])
    if (scoreboard.expect_list[cell_id].record[k][0][7:0] == rec_type) count++;
    return count;
  endfunction

  // expected sequence numbers
  function automatic void renumber(int cell_id);
    foreach (scoreboard.expect_list[cell_id].record[k])
    scoreboard.expect_list[cell_id].record[k][0][31:16] = 16'(k);
  endfunction

  // case files
  function automatic bit load_case();
    if (tb.case_dir == "") begin
      check_fail("no +case_dir given");
      return 0;
    end
    if (!tb.load_run({tb.case_dir, "/run.txt"})) return 0;
    if (!scoreboard.load_expected({tb.case_dir, "/expected.txt"})) return 0;
    if (!tb.load_script({tb.case_dir, "/apb.txt"})) return 0;
    if (!tb.u_radio.load(tb.case_dir)) return 0;
    if (!tb.u_mem.load({tb.case_dir, "/mem.hex"})) return 0;
    for (int c = 0; c < NumCells; c++) begin
      dring_base[c] = '0;
      dring_log2[c] = 0;
      desc_count[c] = 0;
      script_enables[c] = 0;
    end
    irq_check_on = 1;
    foreach (tb.script[k]) begin
      if (int'(tb.script[k].kind) != CmdWriteKind) continue;
      for (int c = 0; c < NumCells; c++) begin
        if (tb.script[k].address == CellBase[c] + RegDringBaseLo)
          dring_base[c][31:0] = tb.script[k].data & 32'hFFFF_FF00;
        if (tb.script[k].address == CellBase[c] + RegDringBaseHi)
          dring_base[c][39:32] = tb.script[k].data[7:0];
        if (tb.script[k].address == CellBase[c] + RegDringLog2)
          dring_log2[c] = tb.script[k].data[3:0] > 12 ? 12 : tb.script[k].data[3:0];
        if (tb.script[k].address == CellBase[c] + RegDringProd)
          desc_count[c] = tb.script[k].data[15:0];
        if (tb.script[k].address == CellBase[c] + RegCtrl) script_enables[c] = tb.script[k].data[0];
      end
    end
    $display("case %s: %0d expected records, watchdog %0d cycles", tb.case_dir,
             scoreboard.expected_total(), tb.cycles_limit);
    return 1;
  endfunction

  function automatic void patch_script(logic [11:0] address, logic [31:0] data);
    bit found = 0;
    foreach (tb.script[k]) begin
      if (int'(tb.script[k].kind) == CmdWriteKind && tb.script[k].address == address) begin
        tb.script[k].data = data;
        found = 1;
      end
    end
    if (!found) check_fail($sformatf("host script writes no 0x%03h", address));
  endfunction

  function automatic void end_defaults();
    for (int c = 0; c < NumCells; c++) begin
      end_consumed[c] = desc_count[c];
      end_read_error[c] = 0;
      end_enabled[c] = script_enables[c];
      end_drops_wanted[c] = 0;
      end_drops_allowed[c] = 0;
      end_stream_errors[c] = 0;
      end_subframe[c] = 0;
    end
    end_subframe_known = 0;
    for (int lane = 0; lane < NumLanes; lane++) end_lane_errors[lane] = 0;
  endfunction

  // A run can end before every expected record is seen, because records dropped at its end
  // leave no gap until a later record is written.
  task automatic run_stream(longint unsigned quiet_limit);
    int stream_at = -1;
    longint unsigned done_cycle = 0;
    for (int k = 0; k < tb.script.size(); k++) begin
      if (int'(tb.script[k].kind) == CmdStreamKind) begin
        stream_at = k;
        break;
      end
      tb.run_command(tb.script[k]);
    end
    tb.u_radio.start();
    scoreboard.stream_start = tb.u_radio.start_cycle;
    scoreboard.streaming = 1;
    tb.u_watchdog.arm(tb.cycles_limit, "expected records");
    if (stream_at >= 0) begin
      fork
        tb.script_thread(stream_at + 1);
      join_none
    end
    fork
      tb.poll_thread();
    join_none
    forever begin
      @(posedge tb.clk);
      if (tb.u_watchdog.fired) break;
      if (tb.u_radio.done && !tb.script_running) begin
        if (scoreboard.all_seen()) break;
        if (quiet_limit != 0) begin
          if (done_cycle == 0) done_cycle = tb.cycle;
          else if (tb.cycle - done_cycle >= quiet_limit) break;
        end
      end
    end
    tb.u_watchdog.disarm();
  endtask

  // one closing record per cell
  task automatic tail_records();
    logic [63:0] word0;
    logic [63:0] word1;
    logic [31:0] data;
    for (int c = 0; c < NumCells; c++) begin
      if (!tb.ring_used[c]) continue;
      reg_get(CellBase[c] + RegDringCons, data);
      put_invalid_desc(c, data[15:0], 8'hE0 + 8'(c), word0, word1);
      expect_error_record(c, scoreboard.expect_list[c].record.size(), data[15:0], word0, word1, 1);
      tb.reg_write(CellBase[c] + RegDringProd, data[15:0] + 1);
      end_consumed[c] = data[15:0] + 1;
    end
    tb.poll_interval = 500;
    tb.u_watchdog.arm(80000, "tail records");
    while (!scoreboard.all_seen() && !tb.u_watchdog.fired) @(posedge tb.clk);
    tb.u_watchdog.disarm();
  endtask

  // counters, status and interrupts
  task automatic end_checks();
    logic [31:0] data;
    logic [7:0] irq_expected;
    int desc_errors;
    for (int c = 0; c < NumCells; c++) begin
      if (!tb.ring_used[c]) continue;
      desc_errors = count_type(c, RecDescError);
      reg_check(CellBase[c] + RegCntDescError, desc_errors, $sformatf("cell %0d CNT_DESC_ERROR", c
                ));
      reg_check(CellBase[c] + RegCntDropped, scoreboard.dropped[c], $sformatf(
                "cell %0d CNT_DROPPED against the sequence gaps", c));
      reg_check(CellBase[c] + RegCntRptError, scoreboard.write_errors[c], $sformatf(
                "cell %0d CNT_RPT_ERROR", c));
      reg_check(CellBase[c] + RegCntOverrun, 0, $sformatf("cell %0d CNT_OVERRUN", c));
      reg_check(CellBase[c] + RegCntExpired, 0, $sformatf("cell %0d CNT_EXPIRED", c));
      reg_check(CellBase[c] + RegCntStreamError, end_stream_errors[c], $sformatf(
                "cell %0d CNT_STREAM_ERROR", c));
      reg_check(CellBase[c] + RegRringWr, scoreboard.written[c] & 16'hFFFF, $sformatf(
                "cell %0d RRING_WR against the write responses", c));
      reg_check(CellBase[c] + RegDringCons, end_consumed[c], $sformatf("cell %0d DRING_CONS", c));
      reg_check(CellBase[c] + RegStatus, {
                28'h0, scoreboard.write_errors[c] != 0, end_read_error[c], 1'b0, end_enabled[c]},
                $sformatf("cell %0d STATUS, no slot in use", c));
      irq_expected = '0;
      irq_expected[IrqWritten] = scoreboard.written[c] != 0;
      irq_expected[IrqDescError] = desc_errors != 0;
      irq_expected[IrqReadError] = end_read_error[c];
      irq_expected[IrqWriteError] = scoreboard.write_errors[c] != 0;
      irq_expected[IrqDropped] = scoreboard.dropped[c] != 0;
      irq_expected[IrqStreamError] = end_stream_errors[c] != 0;
      reg_check(CellBase[c] + RegIrqStatus, irq_expected, $sformatf("cell %0d IRQ_STATUS", c));
      if (end_subframe_known)
        reg_check(CellBase[c] + RegSubframe, end_subframe[c], $sformatf("cell %0d SUBFRAME", c));
      if (end_drops_wanted[c]) begin
        check_true($sformatf("cell %0d: no record was dropped, so the full case never happened", c),
                   scoreboard.dropped[c] != 0);
      end else if (!end_drops_allowed[c]) begin
        check_equal($sformatf("cell %0d records dropped", c), scoreboard.dropped[c], 0);
      end
      $display("cell %0d: %0d records written, %0d dropped, %0d write errors", c,
               scoreboard.written[c], scoreboard.dropped[c], scoreboard.write_errors[c]);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      reg_check(RegLaneErrors + 12'(4 * lane), end_lane_errors[lane], $sformatf(
                "LANE_ERRORS%0d", lane));
    end
  endtask

  task automatic finish_case();
    tb.wait_cycles(4096);
    tb.stop_all_threads();
    for (int c = 0; c < NumCells; c++) tb.drain_ring(c);
    tb.dump_state();
    end_checks();
    scoreboard.final_check();
    $display("%0d irq reads checked against IRQ_STATUS and IRQ_ENABLE", irq_reads_checked);
  endtask

  // One occasion, named by cell and start subframe, gives a single incomplete summary in place
  // of the model's records. It has no latency bound.
  function automatic void expect_incomplete(int cell_id, int unsigned subframe);
    rec_t rec;
    rec_t mask;
    int   first = -1;
    for (int k = scoreboard.expect_list[cell_id].record.size() - 1; k >= 0; k--) begin
      if (scoreboard.expect_list[cell_id].record[k][0][47:32] == subframe) begin
        rec = scoreboard.expect_list[cell_id].record[k];
        scoreboard.expect_list[cell_id].record.delete(k);
        scoreboard.expect_list[cell_id].mask.delete(k);
        scoreboard.expect_list[cell_id].line.delete(k);
        first = k;
      end
    end
    if (first < 0) begin
      check_fail($sformatf("cell %0d has no expected record of subframe %0d", cell_id, subframe));
      return;
    end
    rec[0][7:0] = RecSummary;
    rec[1] = {41'h0, 7'd0, 1'b0, 7'd0, 5'd0, 3'(StatusIncomplete)};
    rec[2] = '0;
    rec[3] = '0;
    mask = {64'h0, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_007F_7F07, 64'h00FF_FFFF_FFFF_03FF};
    scoreboard.expect_list[cell_id].record.insert(first, rec);
    scoreboard.expect_list[cell_id].mask.insert(first, mask);
    scoreboard.expect_list[cell_id].line.insert(first, 0);
    renumber(cell_id);
    for (int k = scoreboard.last_beats.size() - 1; k >= 0; k--) begin
      if (scoreboard.last_beats[k].cell_id == cell_id &&
          scoreboard.last_beats[k].subframe == subframe)
        scoreboard.last_beats.delete(k);
    end
  endfunction

  // lane index of a marker, or -1
  function automatic int find_marker(int lane, int antenna_bit, int number);
    int seen = 0;
    foreach (tb.u_radio.lane_beats[lane][j]) begin
      if (tb.u_radio.lane_beats[lane][j][35] && tb.u_radio.lane_beats[lane][j][32] == antenna_bit)
      begin
        if (seen == number) return j;
        seen++;
      end
    end
    return -1;
  endfunction

  // beat that lane L drops
  function automatic logic [3:0] wrong_user(int lane, int variant, bit marker);
    logic [3:0] user;
    user[3] = marker;
    user[2] = (lane / 2 == 1);
    user[1] = (lane % 2 == 1);
    user[0] = variant[1];
    if (variant % 2 == 0) user[2] = !user[2];
    else user[1] = !user[1];
    return user;
  endfunction

  task automatic set_marker(int lane, int antenna_bit, int subframe, int samples, string what);
    int j = find_marker(lane, antenna_bit, subframe);
    int target;
    if (j < 0) begin
      check_fail($sformatf("%s: lane %0d has no marker %0d", what, lane, subframe));
      return;
    end
    target = j + 2 * samples;
    tb.u_radio.lane_beats[lane][target][35] = 1'b1;
    $display("%s: marker on lane %0d beat %0d (%0d samples after marker %0d)", what, lane, target,
             samples, subframe);
  endtask

  // tests

  // case with end checks
  task automatic test_case_checked(string kind);
    logic [31:0] data;
    int first_tag;
    if (!load_case()) return;
    end_defaults();

    if (kind == "err_lanes") begin
      int positions[$];
      // markers outside the skew
      set_marker(0, 1, 0, 15000, "antenna 1 marker in subframe 0");
      set_marker(3, 1, 1, 5000, "cell 1 antenna 3 marker in its capture");
      set_marker(1, 0, 2, 100, "antenna 2 marker 100 beats late");
      end_stream_errors[0] = 2;
      end_stream_errors[1] = 1;
      // Dropped beats go at the same positions on every lane to keep the lanes aligned.
      for (int k = 0; k < 12; k++) positions.push_front(777 + 30011 * k);
      foreach (positions[k]) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          tb.u_radio.lane_beats[lane].insert(positions[k], {
                                             wrong_user(lane, k, k % 3 == 0), rng.next()});
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) end_lane_errors[lane] = positions.size();
      tb.u_radio.beats_total += positions.size();
      end_subframe_known = 1;
      for (int c = 0; c < NumCells; c++) end_subframe[c] = 6;
    end

    if (kind == "err_stall") begin
      int j0;
      int j1;
      // Lane 3 stops 10,000 samples into the capture of subframe 1 and resumes 3 ms later.
      // Its beats in between go to the wrong lane, so no sample arrives.
      j0 = find_marker(3, 0, 1);
      if (j0 < 0) begin
        check_fail("err_stall: no marker on lane 3");
        return;
      end
      j0 += 2 * 10000;
      j1 = j0 + 2 * 3 * SubframeSamples;
      for (int j = j0; j < j1; j++)
      tb.u_radio.lane_beats[3][j][35:32] = wrong_user(3, 0, tb.u_radio.lane_beats[3][j][35]);
      end_lane_errors[3] = (j1 - j0) > 65535 ? 65535 : j1 - j0;
      $display("err_stall: lane 3 beats %0d to %0d dropped", j0, j1 - 1);
      expect_incomplete(1, 1);
      end_subframe_known = 1;
      for (int c = 0; c < NumCells; c++) end_subframe[c] = 6;
    end

    // A two-repetition capture runs into the next subframe, whose marker it must ignore, so
    // the occasion armed there never starts and is closed at its deadline.
    if (kind == "err_overlap") expect_incomplete(0, 2);

    if (kind == "err_axi") begin
      // DECERR on descriptor 1 of cell 0
      tb.u_mem.add_read_error(dring_base[0] + 40'd256 + 40'd64, 2'b11);
      first_tag = scoreboard.expect_list[0].record[0][0][55:48];
      while (scoreboard.expect_list[0].record.size() != 0 &&
             scoreboard.expect_list[0].record[$][0][55:48] != first_tag) begin
        void'(scoreboard.expect_list[0].record.pop_back());
        void'(scoreboard.expect_list[0].mask.pop_back());
        void'(scoreboard.expect_list[0].line.pop_back());
      end
      end_consumed[0] = 1;
      end_read_error[0] = 1;
      end_enabled[0] = 0;
    end

    tb.apply_reset(2 + rng.below(8));
    if (kind == "err_axi") begin
      // SLVERR on record 1 of cell 1
      for (int k = 0; k < tb.script.size(); k++) begin
        if (int'(tb.script[k].kind) == CmdWriteKind &&
            tb.script[k].address == CellBase[1] + RegRringBaseLo)
          tb.u_mem.add_write_error({8'h0, tb.script[k].data & 32'hFFFF_FFE0} + 40'd32, 2'b10);
      end
    end
    run_stream(0);

    if (kind == "err_axi") begin
      logic [63:0] word0;
      logic [63:0] word1;
      // The failed descriptor is fetched again on enable, and is late by then.
      tb.wait_cycles(2000);
      reg_check(CellBase[0] + RegStatus, 32'h4, "cell 0 STATUS after the read error");
      reg_check(CellBase[0] + RegCtrl, 32'h0, "cell 0 CTRL after the read error");
      reg_check(CellBase[1] + RegStatus, 32'h9, "cell 1 STATUS after the write error");
      tb.u_mem.clear_errors();
      word0 = tb.u_mem.read_word(dring_base[0] + 40'd256);
      word1 = tb.u_mem.read_word(dring_base[0] + 40'd256 + 40'd8);
      expect_error_record(0, scoreboard.expect_list[0].record.size(), 1, word0, word1, 2);
      tb.reg_write(CellBase[0] + RegCtrl, 1);
      tb.reg_write(CellBase[1] + RegCtrl, 1);
      reg_check(CellBase[1] + RegStatus, 32'h1, "cell 1 STATUS after enabling", 32'h0000_000F);
      tb.u_watchdog.arm(40000, "late record after the read error");
      while (!scoreboard.all_seen() && !tb.u_watchdog.fired) @(posedge tb.clk);
      tb.u_watchdog.disarm();
      end_consumed[0] = 2;
      end_read_error[0] = 0;
      end_enabled[0] = 1;
      tb.stop_all_threads();
      tb.drain_ring(0);
      tb.drain_ring(1);
      // write error cleared, still counted
      tb.wait_cycles(100);
      reg_check(CellBase[1] + RegStatus, 32'h1, "cell 1 STATUS", 32'h0000_000F);
      reg_check(CellBase[1] + RegCntRptError, 1, "cell 1 CNT_RPT_ERROR");
      reg_check(CellBase[0] + RegIrqStatus, 32'h0000_0007, "cell 0 IRQ_STATUS");
      reg_check(CellBase[1] + RegIrqStatus, 32'h0000_0009, "cell 1 IRQ_STATUS");
      check_equal("cell 1 write errors seen", scoreboard.write_errors[1], 1);
      tb.wait_cycles(10);
      tb.dump_state();
      scoreboard.final_check();
      return;
    end
    finish_case();
  endtask

  // ring full or report queue full
  task automatic test_ring(bit queue_full);
    int unsigned ring_log2;
    int unsigned poll;
    if (!load_case()) return;
    end_defaults();
    end_drops_wanted[0] = 1;
    if (queue_full) begin
      // The memory takes no write address while the lanes run, so records pile up in the report
      // queue. The latency bound does not hold for a stopped memory, but budget expiry would
      // still show a stalled detector.
      scoreboard.latency_bound = 0;
      fork
        begin
          wait (tb.u_radio.running);
          @(posedge tb.clk);
          force tb.u_mem.awready = 1'b0;
          $display("[%0d] queue_full: write addresses held off", tb.cycle);
          wait (tb.u_radio.done);
          repeat (2000) @(posedge tb.clk);
          release tb.u_mem.awready;
          $display("[%0d] queue_full: write addresses taken again", tb.cycle);
        end
      join_none
    end else begin
      // ring size and software pace vary with the seed; seed 1 keeps four records and 30,000
      if (!$value$plusargs("ring_log2=%d", ring_log2)) ring_log2 = (tb.seed + 1) % 4;
      if (!$value$plusargs("poll=%d", poll))
        poll = tb.seed == 1 ? 30000 : 5000 + (tb.seed * 7919) % 40000;
      patch_script(CellBase[0] + RegRringLog2, ring_log2);
      tb.poll_interval = poll;
      $display("ring_full: cell 0 ring of %0d records, software reads every %0d cycles",
               1 << ring_log2, poll);
    end
    tb.apply_reset(2 + rng.below(8));
    run_stream(120000);
    tail_records();
    finish_case();
  endtask

  // Cell 0 has records waiting in its report queue, none of its writes outstanding, while a burst of
  // cell 1 holds the write channel; the abort is written then. No record of the work from before
  // the abort may be written after the abort is done, and the cell then reports to a new ring.
  task automatic test_abort_queued();
    logic [31:0] data;
    logic [7:0] old_tag;
    int unsigned old_records = 0;
    longint unsigned abort_cycle;
    longint unsigned done_cycle;
    logic [39:0] new_base;
    int unsigned all_descriptors;
    if (!load_case()) return;
    if (!$value$plusargs("descriptors0=%d", all_descriptors)) all_descriptors = desc_count[0];
    end_defaults();
    old_tag = scoreboard.expect_list[0].record[0][0][55:48];
    foreach (scoreboard.expect_list[0].record[k])
    if (scoreboard.expect_list[0].record[k][0][55:48] == old_tag) old_records++;
    tb.apply_reset(2 + rng.below(8));
    fork
      begin
        wait (tb.u_radio.running);
        // a burst of cell 1 starts while cell 0 has records to write
        do
          @(negedge tb.clk);
        while (!(scoreboard.written[0] >= 1 &&
                 scoreboard.written[0] + tb.u_dut.u_perf_mon.writes_out[0] + 2 <= old_records &&
                 tb.axi_awvalid && tb.axi_awready && tb.axi_awid == 1) && !tb.u_radio.done);
        check_true("a burst of cell 1 starts while cell 0 has records to write", !tb.u_radio.done);
        if (!tb.u_radio.done) begin
          // the burst of cell 1 keeps the write channel while its data is held off, and the last
          // write of cell 0 is answered meanwhile
          @(posedge tb.clk);
          force tb.u_mem.wready = 1'b0;
          while (tb.u_dut.u_perf_mon.writes_out[0] != 0) @(posedge tb.clk);
          $display("[%0d] abort_queued: %0d of %0d records of tag %0d written, write data held off",
                   tb.cycle, scoreboard.written[0], old_records, old_tag);
          repeat (200) @(posedge tb.clk);
          check_equal("cell 0 writes outstanding at the abort", tb.u_dut.u_perf_mon.writes_out[0], 0);
          tb.reg_write(CellBase[0] + RegCtrl, 32'h2);
          abort_cycle = tb.cycle;
          repeat (3000) @(posedge tb.clk);
          release tb.u_mem.wready;
          $display("[%0d] abort_queued: write data taken again", tb.cycle);
          while (!tb.irq[0] && tb.cycle - abort_cycle < 60000) @(posedge tb.clk);
          done_cycle = tb.cycle;
          check_true("cell 0 abort done", tb.irq[0]);
          $display("[%0d] abort_queued: abort done %0d cycles after the abort write, %0d of %0d old records written",
                   done_cycle, done_cycle - abort_cycle, scoreboard.written[0], old_records);
          scoreboard.stale_tag[0] = old_tag;
          scoreboard.stale_from[0] = done_cycle;
          check_equal("cell 0 records of the old work written by abort done", scoreboard.written[0],
                      old_records);
          tb.reg_write(CellBase[0] + RegIrqStatus, 32'h40);
          // software empties the old ring before it moves the cell to the new one
          tb.drain_ring(0);
          new_base = scoreboard.rring_base[0] + 40'h40_0000;
          tb.reg_write(CellBase[0] + RegRringBaseLo, new_base[31:0]);
          tb.reg_write(CellBase[0] + RegRringBaseHi, 32'(new_base[39:32]));
          tb.reg_read(CellBase[0] + RegDringCons, data);
          check_equal("cell 0 DRING_CONS after the abort", data, desc_count[0]);
          tb.reg_write(CellBase[0] + RegDringProd, all_descriptors);
          tb.reg_write(CellBase[0] + RegCtrl, 32'h1);
          end_consumed[0] = all_descriptors;
          $display("[%0d] abort_queued: cell 0 enabled again with its report ring at 0x%010h", tb.cycle,
                   new_base);
        end
      end
    join_none
    run_stream(0);
    finish_case();
  endtask

  // The abort is written while the detector works on the last root of an occasion whose items
  // were all issued. Its detections are still written and its summary says aborted.
  task automatic test_abort_late();
    logic [31:0] data;
    longint unsigned abort_cycle;
    int unsigned delay;
    int unsigned all_descriptors;
    int summary_at = -1;
    if (!load_case()) return;
    end_defaults();
    if (!$value$plusargs("descriptors0=%d", all_descriptors)) all_descriptors = desc_count[0];
    if (!$value$plusargs("abort_delay=%d", delay)) delay = 900;
    foreach (scoreboard.expect_list[0].record[k]) begin
      if (summary_at < 0 && scoreboard.expect_list[0].record[k][0][7:0] == RecSummary) summary_at = k;
    end
    if (summary_at < 0) begin
      check_fail("abort_late: cell 0 has no expected summary");
      return;
    end
    scoreboard.expect_list[0].record[summary_at][1][2:0] = 3'd2;
    tb.apply_reset(2 + rng.below(8));
    fork
      begin
        wait (tb.u_radio.running);
        while (tb.u_dut.u_perf_mon.all_issued[0] == 0 && !tb.u_radio.done) @(posedge tb.clk);
        check_true("cell 0 issued every item of its occasion", !tb.u_radio.done);
        if (!tb.u_radio.done) begin
          repeat (delay) @(posedge tb.clk);
          check_true("cell 0 summary not yet written at the abort", scoreboard.written[0] <= summary_at);
          tb.reg_write(CellBase[0] + RegCtrl, 32'h2);
          abort_cycle = tb.cycle;
          $display("[%0d] abort_late: abort written %0d cycles after the last item of cell 0",
                   abort_cycle, abort_cycle - tb.u_dut.u_perf_mon.all_issued_cycle[0]);
          while (!tb.irq[0] && tb.cycle - abort_cycle < 60000) @(posedge tb.clk);
          check_true("cell 0 abort done", tb.irq[0]);
          $display("[%0d] abort_late: abort done, %0d records written", tb.cycle, scoreboard.written[0]);
          tb.reg_write(CellBase[0] + RegIrqStatus, 32'h40);
          tb.reg_write(CellBase[0] + RegDringProd, all_descriptors);
          tb.reg_write(CellBase[0] + RegCtrl, 32'h1);
          end_consumed[0] = all_descriptors;
        end
      end
    join_none
    run_stream(0);
    finish_case();
  endtask

  // The first two-repetition occasion of cell 0 completes and gives the cycle of its capture end
  // relative to its start marker. Every later one is aborted at that offset less a sweep step, so
  // the abort write falls in the cycles around the hand-off of its second repetition. The cell is
  // then enabled again with one more descriptor, and the last occasions must complete.
  task automatic test_abort_sweep();
    localparam longint unsigned SubframeCycles = 80000;
    int unsigned steps[$] = '{21, 19, 17, 15, 13, 11, 9, 7, 5, 3, 2, 1, 0};
    longint unsigned reference;
    longint unsigned target;
    longint unsigned abort_cycle;
    int unsigned all_descriptors;
    int unsigned spacing;
    int unsigned first_subframe;
    if (!load_case()) return;
    end_defaults();
    if (!$value$plusargs("descriptors0=%d", all_descriptors)) all_descriptors = desc_count[0];
    if (!$value$plusargs("sweep_spacing=%d", spacing)) spacing = 3;
    if (!$value$plusargs("sweep_first=%d", first_subframe)) first_subframe = 1;
    tb.apply_reset(2 + rng.below(8));
    fork
      begin
        wait (tb.u_radio.running);
        while (tb.u_dut.u_perf_mon.cap_done_count[0] == 0 && !tb.u_radio.done) @(posedge tb.clk);
        reference = tb.u_dut.u_perf_mon.cap_done_last[0];
        $display("[%0d] abort_sweep: capture end of the reference occasion at cycle %0d", tb.cycle,
                 reference);
        foreach (steps[k]) begin
          // a write completes two cycles after it starts
          target = reference + (k + 1) * spacing * SubframeCycles - steps[k];
          while (tb.u_dut.u_perf_mon.cycle + 2 < target && !tb.u_radio.done) @(posedge tb.clk);
          if (tb.u_radio.done) break;
          tb.reg_write(CellBase[0] + RegCtrl, 32'h2);
          abort_cycle = tb.u_dut.u_perf_mon.cycle;
          $display("[%0d] abort_sweep: abort %0d written %0d cycles before the capture end (%0d CapDone so far)",
                   tb.cycle, k + 1, longint'(target + steps[k]) - longint'(abort_cycle),
                   tb.u_dut.u_perf_mon.cap_done_count[0]);
          while (!tb.irq[0] && tb.u_dut.u_perf_mon.cycle - abort_cycle < 60000) @(posedge tb.clk);
          check_true($sformatf("cell 0 abort %0d done", k + 1), tb.irq[0]);
          tb.reg_write(CellBase[0] + RegIrqStatus, 32'h40);
          tb.reg_write(CellBase[0] + RegDringProd, k + 3 == steps.size() + 2 ? all_descriptors : k + 3);
          tb.reg_write(CellBase[0] + RegCtrl, 32'h1);
        end
        end_consumed[0] = all_descriptors;
      end
    join_none
    run_stream(0);
    finish_case();
  endtask

  // resets alone and in mid-burst
  task automatic test_reset();
    logic [31:0] data;
    logic [63:0] word0;
    logic [63:0] word1;
    logic [31:0] values[$];
    bit reached;
    int unsigned length;

    if (!load_case()) return;
    end_defaults();
    tb.build_register_map();
    irq_check_on = 1;

    // reset alone
    tb.apply_reset(3);
    foreach (tb.regs[i]) begin
      if (int'(tb.regs[i].access) == 1) tb.reg_write(tb.regs[i].address, rng.next());
    end
    tb.reg_write(CellBase[0] + RegIrqEnable, 32'hFF);
    tb.reg_write(CellBase[1] + RegIrqEnable, 32'hFF);
    tb.reg_write(CellBase[0] + RegCtrl, 32'h2);
    tb.wait_abort(0);
    check_equal("irq with abort done before the reset", tb.irq, 2'b01);
    tb.reg_write(CellBase[0] + RegDringProd, 0);
    tb.reg_write(CellBase[1] + RegDringProd, 0);
    tb.reg_write(CellBase[1] + RegCtrl, 32'h1);
    tb.apply_reset(1);
    tb.reg_expect(12'h000, 32'h594B_5001, 32'hFFFF_FFFF,
                  "ID in the first cycle after a short reset");
    check_equal("irq after the reset", tb.irq, 2'b00);
    tb.expect_reset_values(" after a one-cycle reset");

    // descriptor burst
    tb.u_mem.configure(tb.seed, 40, 50, 300);
    clear_expected();
    scoreboard.clear_run();
    for (int c = 0; c < NumCells; c++) begin
      program_rings(c, 40'h00_0300_0000 + 40'(c) * 40'h10_0000, 3,
                    40'h00_0380_0000 + 40'(c) * 40'h10_0000, 6);
      for (int i = 0; i < 6; i++) begin
        put_invalid_desc(c, i, 8'hA0 + 8'(i), word0, word1);
        expect_error_record(c, i, i, word0, word1, 1);
      end
      tb.reg_write(CellBase[c] + RegDringProd, 6);
    end
    tb.reg_write(CellBase[0] + RegCtrl, 1);
    tb.reg_write(CellBase[1] + RegCtrl, 1);
    tb.u_watchdog.arm(20000, "descriptor burst in progress");
    do
      @(negedge tb.clk);
    while (!(ar_accepted >= 3 && r_beats_open >= 1 && r_beats_open <= 12) && !tb.u_watchdog.fired);
    tb.u_watchdog.disarm();
    $display("[%0d] reset with %0d beats of a descriptor burst taken, %0d reads issued", tb.cycle,
             r_beats_open, ar_accepted);
    check_true("descriptor burst in progress at the reset", r_beats_open >= 1 && r_beats_open < 17);
    length = 1 + rng.below(6);
    tb.apply_reset(length);
    tb.u_radio.push_beat(0, 4'b0100, 32'h1234_5678);
    tb.reg_write(CellBase[1] + RegThreshA, 32'h0000_4321);
    reset_aftermath("descriptor burst", 32'h4321, 0);

    // report burst
    clear_expected();
    scoreboard.clear_run();
    tb.u_mem.configure(tb.seed, 25, 50, 300);
    for (int c = 0; c < NumCells; c++) begin
      program_rings(c, 40'h00_0500_0000 + 40'(c) * 40'h10_0000, 3,
                    40'h00_0580_0000 + 40'(c) * 40'h10_0000, 6);
      for (int i = 0; i < 6; i++) begin
        put_invalid_desc(c, i, 8'hB0 + 8'(i), word0, word1);
        expect_error_record(c, i, i, word0, word1, 1);
      end
      tb.reg_write(CellBase[c] + RegDringProd, 6);
    end
    tb.reg_write(CellBase[0] + RegCtrl, 1);
    tb.reg_write(CellBase[1] + RegCtrl, 1);
    tb.u_watchdog.arm(40000, "report burst in progress");
    do
      @(negedge tb.clk);
    while (!(w_bursts_done >= 2 && w_beats_open >= 1 && w_beats_open <= 2 &&
             aw_accepted > w_bursts_done) && !tb.u_watchdog.fired);
    tb.u_watchdog.disarm();
    $display("[%0d] reset with %0d beats of a record written, %0d records before it", tb.cycle,
             w_beats_open, w_bursts_done);
    check_true("report burst in progress at the reset", w_beats_open >= 1 && w_beats_open <= 3);
    length = 1 + rng.below(6);
    tb.apply_reset(length);
    tb.u_radio.push_beat(3, 4'b0000, 32'h8765_4321);
    tb.reg_write(CellBase[0] + RegBudget, 32'd12345);
    reset_aftermath("report burst", 32'd12345, 3);

    // full occasion from reset
    clear_expected();
    scoreboard.clear_run();
    for (int c = 0; c < NumCells; c++) begin
      tb.ring_read[c] = 0;
      tb.ring_used[c] = 0;
    end
    if (!scoreboard.load_expected({tb.case_dir, "/expected.txt"})) return;
    tb.u_mem.configure(tb.seed, 70, 80, 40);
    tb.apply_reset(1 + rng.below(6));
    tb.u_radio.push_beat(1, 4'b0000, 32'h0000_0001);
    end_lane_errors[1] = 1;
    run_stream(0);
    finish_case();
  endtask

  // state after a reset in mid-traffic
  task automatic reset_aftermath(string what, logic [31:0] written, int lane);
    logic [31:0] values[$];
    longint unsigned valid_before = axi_valid_cycles;
    int unsigned responses_before = tb.u_mon.responses[0] + tb.u_mon.responses[1];
    int unsigned reads_before = tb.u_axi_chk.ar_total;
    tb.wait_cycles(400);
    check_equal({"AXI requests after the reset in a ", what}, axi_valid_cycles - valid_before, 0);
    check_equal({"write responses after the reset in a ", what},
                tb.u_mon.responses[0] + tb.u_mon.responses[1] - responses_before, 0);
    check_equal({"reads after the reset in a ", what}, tb.u_axi_chk.ar_total - reads_before, 0);
    foreach (tb.regs[i]) begin
      values.push_back(tb.regs[i].reset);
      if (tb.regs[i].address == RegLaneErrors + 12'(4 * lane)) values[i] = 1;
      if (lane == 0 && tb.regs[i].address == CellBase[1] + RegThreshA) values[i] = written;
      if (lane == 3 && tb.regs[i].address == CellBase[0] + RegBudget) values[i] = written;
    end
    tb.expect_all({" after the reset in a ", what}, values);
    check_equal({"irq after the reset in a ", what}, tb.irq, 2'b00);
  endtask

  // the error record of an invalid descriptor as the interface specification gives it
  function automatic rec_t error_record(int cell_id, int unsigned seq, int unsigned index,
                                        logic [63:0] word0, logic [63:0] word1, bit overflow);
    rec_t rec;
    rec[0] = {
      8'h00, word1[63:56], word0[15:0], 16'(seq), 6'b0, 1'(cell_id), overflow, 8'(RecDescError)
    };
    rec[1] = {40'h0, 16'(index), 8'd1};
    rec[2] = word0;
    rec[3] = word1;
    return rec;
  endfunction

  // software's read of one ring slot against the record expected there
  task automatic check_slot(int cell_id, logic [39:0] ring_base, int unsigned ring_log2,
                            int unsigned index, rec_t expected);
    rec_t rec;
    logic [39:0] address = ring_base + 40'(32 * (index % (1 << ring_log2)));
    for (int w = 0; w < RecWords; w++) rec[w] = tb.u_mem.read_word(address + 40'(8 * w));
    check_true($sformatf("cell %0d ring index %0d: read %s, expected %s", cell_id, index,
                         rec_text(rec), rec_text(expected)),
               ((rec ^ expected) & ErrorMask) == '0);
    check_equal($sformatf("cell %0d ring index %0d (seq %0d) overflow flag", cell_id, index,
                          expected[0][31:16]), rec[0][8], expected[0][8]);
  endtask

  // cycles between which each drop of a cell is known to fall, in the order of the drops
  longint unsigned drop_after[NumCells][$];
  longint unsigned drop_by[NumCells][$];

  function automatic void clear_drops();
    for (int c = 0; c < NumCells; c++) begin
      drop_after[c].delete();
      drop_by[c].delete();
    end
  endfunction

  function automatic void note_drop(int cell_id, longint unsigned after, longint unsigned by);
    drop_after[cell_id].push_back(after);
    drop_by[cell_id].push_back(by);
  endfunction

  // Whether the flag is pending at the end of cycle t, so that a write raised at t + 1 carries it.
  // It is pending from the last drop at or before t until a counted OKAY, at or before t, of a
  // flagged write issued in or after the cycle of that drop (raised one cycle later). A drop is
  // known only to fall in its window, and a window that leaves the answer open fails.
  function automatic bit flag_pending(int cell_id, longint unsigned t, string what);
    int last = -1;
    foreach (drop_by[cell_id][k]) begin
      if (drop_by[cell_id][k] <= t) last = k;
      else if (drop_after[cell_id][k] <= t)
        check_fail($sformatf("cell %0d %s: drop between cycles %0d and %0d, undecided at cycle %0d",
                             cell_id, what, drop_after[cell_id][k], drop_by[cell_id][k], t));
    end
    if (last < 0) return 0;
    foreach (tb.u_mon.answers[cell_id][k]) begin
      if (!tb.u_mon.answers[cell_id][k].counted || tb.u_mon.answers[cell_id][k].resp != 2'b00 ||
          !tb.u_mon.answers[cell_id][k].rec[0][8] || tb.u_mon.answers[cell_id][k].answered > t)
        continue;
      if (tb.u_mon.answers[cell_id][k].raised > drop_by[cell_id][last]) return 0;
      if (tb.u_mon.answers[cell_id][k].raised > drop_after[cell_id][last])
        check_fail($sformatf("cell %0d %s: write of seq %0d raised at cycle %0d within the drop window %0d to %0d",
                             cell_id, what, tb.u_mon.answers[cell_id][k].rec[0][31:16],
                             tb.u_mon.answers[cell_id][k].raised, drop_after[cell_id][last],
                             drop_by[cell_id][last]));
    end
    return 1;
  endfunction

  // Every write of the records from first_seq on must carry the flag exactly while it is pending,
  // and a record from first_seq on must have cleared it by the end.
  function automatic void check_flag_writes(int cell_id, int unsigned first_seq);
    bit found = 0;
    foreach (tb.u_mon.answers[cell_id][k]) begin
      if (tb.u_mon.answers[cell_id][k].rec[0][31:16] < first_seq) continue;
      if (tb.u_mon.answers[cell_id][k].counted && tb.u_mon.answers[cell_id][k].resp == 2'b00 &&
          tb.u_mon.answers[cell_id][k].rec[0][8])
        found = 1;
      $display("cell %0d write of seq %0d at 0x%0h raised at %0d, answered at %0d with %0d%s, flag %0d",
               cell_id, tb.u_mon.answers[cell_id][k].rec[0][31:16],
               tb.u_mon.answers[cell_id][k].address, tb.u_mon.answers[cell_id][k].raised,
               tb.u_mon.answers[cell_id][k].answered, tb.u_mon.answers[cell_id][k].resp,
               tb.u_mon.answers[cell_id][k].counted ? "" : " (not counted)",
               tb.u_mon.answers[cell_id][k].rec[0][8]);
      check_equal($sformatf("cell %0d overflow flag of the write of seq %0d raised at cycle %0d",
                            cell_id, tb.u_mon.answers[cell_id][k].rec[0][31:16],
                            tb.u_mon.answers[cell_id][k].raised),
                  tb.u_mon.answers[cell_id][k].rec[0][8],
                  flag_pending(cell_id, tb.u_mon.answers[cell_id][k].raised - 1, "flag of a write"));
    end
    foreach (drop_by[cell_id][k])
      $display("cell %0d drop between cycles %0d and %0d", cell_id, drop_after[cell_id][k],
               drop_by[cell_id][k]);
    check_true($sformatf("cell %0d: a record from seq %0d on carried the overflow flag and was counted",
                         cell_id, first_seq), found);
    check_true($sformatf("cell %0d: the overflow flag of the last drop cleared by the end", cell_id),
               !flag_pending(cell_id, tb.cycle, "flag at the end"));
  endfunction

  task automatic wait_value(int cell_id, logic [11:0] offset, logic [31:0] value, string what);
    bit reached;
    wait_register(CellBase[cell_id] + offset, value, 32'hFFFF_FFFF, 20000, reached);
    check_true($sformatf("cell %0d %s within 20,000 cycles", cell_id, what), reached);
  endtask

  // a small report ring on one cell, with write answers slow enough to be held back
  task automatic overflow_setup(int cell_id, logic [39:0] ring_base, int unsigned ring_log2);
    irq_check_on = 1;
    tb.build_register_map();
    tb.apply_reset(2 + rng.below(6));
    tb.u_mem.configure(tb.seed, 70, 80, 40, 20);
    scoreboard.writes_allowed = 4;
    clear_drops();
    program_rings(cell_id, 40'h00_0700_0000 + 40'(cell_id) * 40'h10_0000, 4, ring_base, ring_log2);
    tb.reg_write(CellBase[cell_id] + RegIrqEnable, 32'hFF);
  endtask

  // enable the cell and release descriptors up to prod into a ring that software does not read,
  // so that the records past its size are dropped
  task automatic fill_and_drop(int cell_id, int unsigned prod, int unsigned dropped,
                               int unsigned kept);
    longint unsigned drop_start;

    tb.reg_write(CellBase[cell_id] + RegCtrl, 1);
    drop_start = tb.cycle;
    tb.reg_write(CellBase[cell_id] + RegDringProd, prod);
    wait_value(cell_id, RegDringCons, prod, "descriptors up to the drops consumed");
    wait_value(cell_id, RegCntDropped, dropped, "records dropped");
    note_drop(cell_id, drop_start, tb.cycle);
    wait_value(cell_id, RegRringWr, kept, "the ring filled");
    tb.wait_cycles(200);
  endtask

  // A record that carries the overflow flag is lost to an error response. The flag must stay
  // pending and reach the first record counted after it. With rewrite clear, a ring of two takes
  // records 0 and 1 and drops 2 to 4; software then reads both, record 5 is answered SLVERR and
  // records 6 to 8 follow one at a time. With rewrite set, a ring of four takes records 0 to 3 and
  // drops 4 and 5; records 6 to 8 are written with their answers held back, record 6 is answered
  // SLVERR with 7 and 8 behind it, the rewrite of 7 is answered DECERR with 8 behind it, and
  // record 9 follows the counted rewrite of 8.
  task automatic test_overflow_lost(bit rewrite);
    int cell_id = rewrite ? 1 : 0;
    int other = 1 - cell_id;
    int unsigned ring_log2 = rewrite ? 2 : 1;
    int unsigned kept = 1 << ring_log2;
    int unsigned dropped = rewrite ? 2 : 3;
    int unsigned first = kept + dropped;
    int unsigned last = first + 3;
    int unsigned lost = rewrite ? 2 : 1;
    logic [39:0] ring_base = 40'h00_0780_0000 + 40'(cell_id) * 40'h10_0000;
    logic [63:0] word0[16];
    logic [63:0] word1[16];

    overflow_setup(cell_id, ring_base, ring_log2);
    for (int i = 0; i <= last; i++) begin
      put_invalid_desc(cell_id, i, 8'hD0 + 8'(i), word0[i], word1[i]);
      expect_error_record(cell_id, i, i, word0[i], word1[i], 1);
    end

    // a ring that software does not read: the records past its size are dropped
    fill_and_drop(cell_id, first, dropped, kept);
    reg_check(CellBase[cell_id] + RegStatus, 32'h1, $sformatf("cell %0d STATUS with the ring full",
                                                             cell_id));
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h13, $sformatf(
              "cell %0d IRQ_STATUS with the ring full", cell_id));
    for (int i = 0; i < kept; i++)
      check_slot(cell_id, ring_base, ring_log2, i, error_record(cell_id, i, i, word0[i], word1[i], 0));
    tb.drain_ring(cell_id);
    reg_check(CellBase[cell_id] + RegRringRd, kept, $sformatf("cell %0d RRING_RD after the read",
                                                             cell_id));

    if (!rewrite) begin
      // record 5 carries the flag and is answered SLVERR
      tb.u_mem.add_write_error(ring_base + 40'(32 * ((first - dropped) % kept)), 2'b10);
      tb.reg_write(CellBase[cell_id] + RegDringProd, first + 1);
      wait_value(cell_id, RegCntRptError, 1, "record lost to SLVERR");
      tb.wait_cycles(100);
      reg_check(CellBase[cell_id] + RegRringWr, kept, $sformatf(
                "cell %0d RRING_WR after the lost record", cell_id));
      reg_check(CellBase[cell_id] + RegStatus, 32'h9, $sformatf(
                "cell %0d STATUS after the lost record", cell_id));
      reg_check(CellBase[cell_id] + RegIrqStatus, 32'h1B, $sformatf(
                "cell %0d IRQ_STATUS after the lost record", cell_id));

      // records 6 to 8 one at a time, each read by software before the next
      for (int i = first + 1; i <= last; i++) begin
        tb.reg_write(CellBase[cell_id] + RegDringProd, i + 1);
        wait_value(cell_id, RegRringWr, i + 1 - dropped - lost, $sformatf("record %0d written", i));
        check_slot(cell_id, ring_base, ring_log2, i - dropped - lost, error_record(
                   cell_id, i, i, word0[i], word1[i], i == first + 1));
        tb.drain_ring(cell_id);
      end
    end else begin
      // records 6 to 8 with their answers held back; record 6 answered SLVERR, the rewrite of 7
      // answered DECERR (bursts 5 and 8 of the cell)
      tb.u_mem.add_write_error_burst(cell_id, kept + 1, 2'b10);
      tb.u_mem.add_write_error_burst(cell_id, kept + 4, 2'b11);
      tb.u_mem.hold_write_responses(cell_id, 1);
      tb.reg_write(CellBase[cell_id] + RegDringProd, first + 3);
      tb.u_watchdog.arm(20000, "three record writes outstanding");
      while (tb.u_mon.outstanding[cell_id] < 3 && !tb.u_watchdog.fired) @(posedge tb.clk);
      tb.u_watchdog.disarm();
      tb.wait_cycles(50);
      check_equal($sformatf("cell %0d writes outstanding before the answers", cell_id),
                  tb.u_mon.outstanding[cell_id], 3);

      // hold the answers again until both rewrites are out
      tb.u_mem.hold_write_responses(cell_id, 0);
      tb.u_watchdog.arm(20000, "answers of the first writes");
      while (tb.u_mon.answers[cell_id].size() < kept + 3 && !tb.u_watchdog.fired)
        @(posedge tb.clk);
      tb.u_mem.hold_write_responses(cell_id, 1);
      while (tb.u_mon.outstanding[cell_id] < 2 && !tb.u_watchdog.fired) @(posedge tb.clk);
      tb.u_watchdog.disarm();
      tb.wait_cycles(50);
      check_equal($sformatf("cell %0d rewrites outstanding", cell_id),
                  tb.u_mon.outstanding[cell_id], 2);
      tb.u_mem.hold_write_responses(cell_id, 0);
      wait_value(cell_id, RegCntRptError, 2, "two records lost");
      wait_value(cell_id, RegRringWr, kept + 1, "the rewrite of record 8 counted");
      check_slot(cell_id, ring_base, ring_log2, kept, error_record(
                 cell_id, first + 2, first + 2, word0[first+2], word1[first+2], 1));
      tb.drain_ring(cell_id);

      // record 9 after the flag has been counted
      tb.reg_write(CellBase[cell_id] + RegDringProd, last + 1);
      wait_value(cell_id, RegRringWr, kept + 2, "record 9 written");
      check_slot(cell_id, ring_base, ring_log2, kept + 1, error_record(
                 cell_id, last, last, word0[last], word1[last], 0));
      tb.drain_ring(cell_id);
    end

    tb.wait_cycles(200);
    check_flag_writes(cell_id, first);
    reg_check(CellBase[cell_id] + RegCntDropped, dropped, $sformatf("cell %0d CNT_DROPPED", cell_id));
    reg_check(CellBase[cell_id] + RegCntRptError, lost, $sformatf("cell %0d CNT_RPT_ERROR", cell_id
              ));
    reg_check(CellBase[cell_id] + RegCntDescError, last + 1, $sformatf("cell %0d CNT_DESC_ERROR",
                                                                       cell_id));
    reg_check(CellBase[cell_id] + RegDringCons, last + 1, $sformatf("cell %0d DRING_CONS", cell_id));
    reg_check(CellBase[cell_id] + RegRringWr, last + 1 - dropped - lost, $sformatf(
              "cell %0d RRING_WR", cell_id));
    reg_check(CellBase[cell_id] + RegStatus, 32'h9, $sformatf(
              "cell %0d STATUS, enabled with a write error and no slot in use", cell_id));
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h1B, $sformatf("cell %0d IRQ_STATUS", cell_id));
    check_equal($sformatf("irq[%0d]", cell_id), tb.irq[cell_id], 1);
    reg_check(CellBase[other] + RegIrqStatus, 0, $sformatf("cell %0d IRQ_STATUS", other));
    reg_check(CellBase[other] + RegRringWr, 0, $sformatf("cell %0d RRING_WR", other));
    check_equal($sformatf("cell %0d write errors seen", cell_id), scoreboard.write_errors[cell_id],
                lost);
    scoreboard.final_check();
    $display("%0d irq reads checked against IRQ_STATUS and IRQ_ENABLE", irq_reads_checked);
  endtask

  // A record with the overflow flag is still in flight when the next drop falls, so its OKAY must
  // leave the flag of that drop pending. A ring of two that software does not read takes records 0
  // and 1 and drops 2. Software frees one slot, record 3 is written with the flag and its answer
  // held back, record 4 finds the ring full, and record 3 is then answered. Software reads both,
  // record 5 must carry the flag and record 6 must not.
  task automatic test_overflow_inflight();
    int cell_id = 0;
    int other = 1;
    int unsigned ring_log2 = 1;
    int unsigned kept = 1 << ring_log2;
    int unsigned held = kept + 1;
    int unsigned last = held + 3;
    logic [39:0] ring_base = 40'h00_0780_0000;
    logic [63:0] word0[8];
    logic [63:0] word1[8];
    longint unsigned drop_start;

    overflow_setup(cell_id, ring_base, ring_log2);
    for (int i = 0; i <= last; i++) begin
      put_invalid_desc(cell_id, i, 8'hE0 + 8'(i), word0[i], word1[i]);
      expect_error_record(cell_id, i, i, word0[i], word1[i], 1);
    end

    // records 0 and 1 fill the ring, record 2 is dropped
    fill_and_drop(cell_id, kept + 1, 1, kept);
    reg_check(CellBase[cell_id] + RegStatus, 32'h1, "cell 0 STATUS with the ring full");
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h13, "cell 0 IRQ_STATUS with the ring full");
    for (int i = 0; i < kept; i++)
      check_slot(cell_id, ring_base, ring_log2, i, error_record(cell_id, i, i, word0[i], word1[i], 0));

    // software frees one slot
    tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'hFF);
    tb.reg_write(CellBase[cell_id] + RegRringRd, 1);

    // record 3 written with its answer held back
    tb.u_mem.hold_write_responses(cell_id, 1);
    tb.reg_write(CellBase[cell_id] + RegDringProd, held + 1);
    tb.u_watchdog.arm(20000, "record 3 written");
    while (tb.u_mon.outstanding[cell_id] < 1 && !tb.u_watchdog.fired) @(posedge tb.clk);
    tb.u_watchdog.disarm();
    wait_value(cell_id, RegDringCons, held + 1, "descriptor of record 3 consumed");

    // record 4 finds the ring full while record 3 is in flight
    drop_start = tb.cycle;
    tb.reg_write(CellBase[cell_id] + RegDringProd, held + 2);
    wait_value(cell_id, RegCntDropped, 2, "record 4 dropped");
    note_drop(cell_id, drop_start, tb.cycle);
    wait_value(cell_id, RegDringCons, held + 2, "descriptor of record 4 consumed");
    tb.wait_cycles(50);
    check_equal("cell 0 writes outstanding at the second drop", tb.u_mon.outstanding[cell_id], 1);
    check_equal("cell 0 writes answered at the second drop", tb.u_mon.answers[cell_id].size(),
                kept);
    reg_check(CellBase[cell_id] + RegRringWr, kept, "cell 0 RRING_WR with record 3 in flight");
    reg_check(CellBase[cell_id] + RegStatus, 32'h1, "cell 0 STATUS with record 3 in flight");
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h12, "cell 0 IRQ_STATUS with record 3 in flight");

    // record 3 answered OKAY and counted
    tb.u_mem.hold_write_responses(cell_id, 0);
    wait_value(cell_id, RegRringWr, kept + 1, "record 3 counted");
    check_slot(cell_id, ring_base, ring_log2, kept, error_record(
               cell_id, held, held, word0[held], word1[held], 1));
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h13, "cell 0 IRQ_STATUS after record 3");
    tb.drain_ring(cell_id);

    // record 5 follows the drop of record 4, record 6 the counted record 5
    for (int i = held + 2; i <= last; i++) begin
      tb.reg_write(CellBase[cell_id] + RegDringProd, i + 1);
      wait_value(cell_id, RegRringWr, i - 1, $sformatf("record %0d written", i));
      check_slot(cell_id, ring_base, ring_log2, i - 2, error_record(
                 cell_id, i, i, word0[i], word1[i], i == held + 2));
      tb.drain_ring(cell_id);
    end

    tb.wait_cycles(200);
    check_flag_writes(cell_id, held);
    reg_check(CellBase[cell_id] + RegCntDropped, 2, "cell 0 CNT_DROPPED");
    reg_check(CellBase[cell_id] + RegCntRptError, 0, "cell 0 CNT_RPT_ERROR");
    reg_check(CellBase[cell_id] + RegCntDescError, last + 1, "cell 0 CNT_DESC_ERROR");
    reg_check(CellBase[cell_id] + RegDringCons, last + 1, "cell 0 DRING_CONS");
    reg_check(CellBase[cell_id] + RegRringWr, last - 1, "cell 0 RRING_WR");
    reg_check(CellBase[cell_id] + RegRringRd, last - 1, "cell 0 RRING_RD after the reads");
    reg_check(CellBase[cell_id] + RegStatus, 32'h1, "cell 0 STATUS, enabled with no slot in use");
    reg_check(CellBase[cell_id] + RegIrqStatus, 32'h13, "cell 0 IRQ_STATUS");
    check_equal("irq[0]", tb.irq[cell_id], 1);
    reg_check(CellBase[other] + RegIrqStatus, 0, "cell 1 IRQ_STATUS");
    reg_check(CellBase[other] + RegRringWr, 0, "cell 1 RRING_WR");
    check_equal("cell 0 write errors seen", scoreboard.write_errors[cell_id], 0);
    scoreboard.final_check();
    $display("%0d irq reads checked against IRQ_STATUS and IRQ_ENABLE", irq_reads_checked);
  endtask

  // interrupt events, enables and W1C
  task automatic test_irq();
    logic [63:0] word0;
    logic [63:0] word1;
    logic [31:0] data;
    bit reached;
    int unsigned index;

    irq_check_on = 1;
    tb.build_register_map();
    tb.apply_reset(2 + rng.below(6));
    tb.u_mem.configure(tb.seed, 70, 80, 40);
    for (int c = 0; c < NumCells; c++) begin
      program_rings(c, 40'h00_0600_0000 + 40'(c) * 40'h10_0000, 3,
                    40'h00_0680_0000 + 40'(c) * 40'h10_0000, 0);
      scoreboard.rring_log2[c] = 0;
    end

    for (int c = 0; c < NumCells; c++) begin
      int other = 1 - c;
      int unsigned seq = 0;
      logic [39:0] ring_address = 40'h00_0680_0000 + 40'(c) * 40'h10_0000;
      tb.reg_write(CellBase[other] + RegIrqEnable, 32'hFF);
      tb.reg_write(CellBase[c] + RegIrqEnable, 32'h00);
      index = 0;

      // record written and descriptor error
      put_invalid_desc(c, index, 8'hC0, word0, word1);
      expect_error_record(c, seq++, index, word0, word1, 1);
      tb.reg_write(CellBase[c] + RegCtrl, 1);
      tb.reg_write(CellBase[c] + RegDringProd, ++index);
      wait_event(c, 8'h03, "record written and descriptor error");
      tb.drain_ring(c);

      // dropped record, ring of one
      put_invalid_desc(c, index, 8'hC1, word0, word1);
      expect_error_record(c, seq++, index, word0, word1, 1);
      put_invalid_desc(c, index + 1, 8'hC2, word0, word1);
      expect_error_record(c, seq++, index + 1, word0, word1, 1);
      tb.reg_write(CellBase[c] + RegDringProd, index + 2);
      index += 2;
      wait_event(c, 8'h13, "record written, then one dropped");
      reg_check(CellBase[c] + RegCntDropped, 1, "one record dropped");
      tb.drain_ring(c);

      // overflow flag
      put_invalid_desc(c, index, 8'hC3, word0, word1);
      expect_error_record(c, seq++, index, word0, word1, 1);
      tb.reg_write(CellBase[c] + RegDringProd, ++index);
      wait_event(c, 8'h03, "record after the drop");
      check_true($sformatf("cell %0d overflow flag after the drop", c), (tb.u_mem.read_word(
                 ring_address) & 64'h100) != 0);
      tb.drain_ring(c);

      // report write error
      tb.u_mem.add_write_error(ring_address, c == 0 ? 2'b10 : 2'b11);
      put_invalid_desc(c, index, 8'hC4, word0, word1);
      expect_error_record(c, seq++, index, word0, word1, 1);
      tb.reg_write(CellBase[c] + RegDringProd, ++index);
      wait_event(c, 8'h0A, "report write error");
      reg_check(CellBase[c] + RegStatus, 32'h9, "STATUS with a write error");
      tb.u_mem.clear_errors();
      tb.drain_ring(c);

      // descriptor read error
      tb.u_mem.add_read_error(dring_base[c] + 40'(256 * (index % 8)), c == 0 ? 2'b11 : 2'b10);
      put_invalid_desc(c, index, 8'hC5, word0, word1);
      tb.reg_write(CellBase[c] + RegDringProd, index + 1);
      wait_event(c, 8'h04, "descriptor read error");
      reg_check(CellBase[c] + RegStatus, 32'hC, "STATUS with a read and a write error");
      reg_check(CellBase[c] + RegCtrl, 32'h0, "CTRL after the read error");
      reg_check(CellBase[c] + RegDringCons, index, "DRING_CONS after the read error");
      tb.u_mem.clear_errors();

      // enable clears STATUS bits 2 and 3
      expect_error_record(c, seq++, index, word0, word1, 1);
      tb.reg_write(CellBase[c] + RegCtrl, 1);
      reg_check(CellBase[c] + RegStatus, 32'h1, "STATUS after enabling", 32'h0000_000F);
      index++;
      wait_event(c, 8'h03, "record after enabling");
      tb.drain_ring(c);

      // abort done
      tb.reg_write(CellBase[c] + RegCtrl, 2);
      tb.wait_abort(c);
      wait_event(c, 8'h40, "abort done");

      // lone antenna-1 marker
      tb.u_radio.push_beat(2 * c, {1'b1, 1'(c), 2'b01}, 32'h0);
      for (int k = 0; k < 80; k++) tb.u_radio.push_beat(2 * c, {1'b0, 1'(c), 2'b01}, 32'(k));
      wait_event(c, 8'h80, "stream error");
      reg_check(CellBase[c] + RegCntStreamError, 1, "CNT_STREAM_ERROR");
      reg_check(CellBase[c] + RegSubframe, 32'hFFFF, "SUBFRAME after the stream error");

      // other cell quiet
      reg_check(CellBase[other] + RegIrqStatus, 0, "other cell");
      check_equal($sformatf("irq[%0d] while cell %0d had events", other, c), tb.irq[other], 0);

      same_cycle_clear(c);
      tb.reg_write(CellBase[c] + RegIrqEnable, 32'h00);
      tb.reg_write(CellBase[other] + RegIrqEnable, 32'h00);
    end
    scoreboard.final_check();
    $display("%0d irq reads checked against IRQ_STATUS and IRQ_ENABLE", irq_reads_checked);
  endtask

  // one event: irq under several enables, then W1C bit by bit
  task automatic wait_event(int cell_id, logic [7:0] bits, string what);
    bit reached;
    logic [31:0] data;
    logic [7:0] enables[$];
    logic [7:0] status;
    wait_register(CellBase[cell_id] + RegIrqStatus, bits, 32'hFF, 20000, reached);
    check_true($sformatf("cell %0d %s: IRQ_STATUS 0x%02h within 20,000 cycles", cell_id, what, bits
               ), reached);
    tb.wait_cycles(50);
    reg_check(CellBase[cell_id] + RegIrqStatus, bits, $sformatf("cell %0d %s", cell_id, what));
    reg_get(CellBase[cell_id] + RegIrqStatus, data);
    status  = data[7:0];
    enables = '{8'h00, 8'hFF, bits, ~bits};
    for (int b = 0; b < 8; b++) enables.push_back(8'(1 << b));
    enables.push_back(8'(rng.next()));
    foreach (enables[k]) begin
      tb.reg_write(CellBase[cell_id] + RegIrqEnable, enables[k]);
      @(negedge tb.clk);
      check_equal($sformatf(
                  "cell %0d %s: irq[%0d] with IRQ_STATUS 0x%02h, IRQ_ENABLE 0x%02h",
                  cell_id,
                  what,
                  cell_id,
                  status,
                  enables[k]
                  ), tb.irq[cell_id], |(status & enables[k]));
    end

    // W1C
    tb.reg_write(CellBase[cell_id] + RegIrqEnable, 32'hFF);
    tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'h0);
    tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'hFFFF_FF00);
    reg_check(CellBase[cell_id] + RegIrqStatus, status, $sformatf(
              "cell %0d %s after writing zeros", cell_id, what));
    for (int b = 0; b < 8; b++) begin
      if (!status[b]) continue;
      tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'(1 << b));
      status[b] = 1'b0;
      @(negedge tb.clk);
      check_equal($sformatf("cell %0d %s: irq after clearing bit %0d", cell_id, what, b),
                  tb.irq[cell_id], status != 0);
      reg_check(CellBase[cell_id] + RegIrqStatus, status, $sformatf(
                "cell %0d %s after clearing bit %0d", cell_id, what, b));
    end
    tb.reg_write(CellBase[cell_id] + RegIrqEnable, 32'h00);
  endtask

  // The abort-done delay is measured on irq first. The clearing write is then swept across
  // the event, and the bit must survive a write in the cycle it is set.
  task automatic same_cycle_clear(int cell_id);
    longint unsigned delay;
    longint unsigned event_edge;
    bit hit_same = 0;
    bit hit_before = 0;
    bit hit_after = 0;
    logic [31:0] data;

    tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'hFF);
    tb.reg_write(CellBase[cell_id] + RegIrqEnable, 32'h40);
    irq_rose[cell_id] = 0;
    tb.reg_write(CellBase[cell_id] + RegCtrl, 2);
    tb.wait_cycles(64);
    check_true($sformatf("cell %0d abort done raised irq", cell_id), irq_rose[cell_id]);
    delay = irq_rise_edge[cell_id] - abort_edge[cell_id];
    $display("cell %0d: abort done %0d edges after the abort write", cell_id, delay);

    for (int wait_count = 0; wait_count < int'(delay) + 3; wait_count++) begin
      bit expect_set;
      tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'h40);
      irq_rose[cell_id] = 0;
      tb.reg_write(CellBase[cell_id] + RegCtrl, 2);
      repeat (wait_count) @(posedge tb.clk);
      tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'h40);
      tb.wait_cycles(64);
      event_edge = irq_rose[cell_id] ? irq_rise_edge[cell_id] : abort_edge[cell_id] + delay;
      expect_set = clear_edge[cell_id] <= event_edge;
      if (clear_edge[cell_id] == event_edge) hit_same = 1;
      if (clear_edge[cell_id] < event_edge) hit_before = 1;
      if (clear_edge[cell_id] > event_edge) hit_after = 1;
      reg_get(CellBase[cell_id] + RegIrqStatus, data);
      check_equal($sformatf(
                  "cell %0d abort done at edge %0d, clearing write at edge %0d: bit 6",
                  cell_id,
                  event_edge,
                  clear_edge[cell_id]
                  ), data[IrqAbortDone], expect_set);
    end
    check_true($sformatf("cell %0d: a clearing write fell in the cycle of abort done", cell_id),
               hit_same);
    check_true($sformatf("cell %0d: clearing writes before and after abort done", cell_id),
               hit_before && hit_after);
    tb.reg_write(CellBase[cell_id] + RegIrqStatus, 32'hFF);
    reg_check(CellBase[cell_id] + RegIrqStatus, 0, "after the set-and-clear runs");
  endtask

endmodule
