// the bench computes in wide integers and updates its own state with blocking writes on clock
// edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_overrun;

  import ykp_tb_pkg::*;

  localparam int unsigned NumLanes = 4;
  localparam logic [11:0] CellBase[NumCells] = '{12'h100, 12'h200};

  // register offsets within a cell block
  localparam logic [11:0] RegStatus = 12'h04;
  localparam logic [11:0] RegIrqStatus = 12'h08;
  localparam logic [11:0] RegIrqEnable = 12'h0C;
  localparam logic [11:0] RegDringCons = 12'h20;
  localparam logic [11:0] RegRringWr = 12'h30;
  localparam logic [11:0] RegCntDropped = 12'h54;
  localparam logic [11:0] RegCntOverrun = 12'h58;
  localparam logic [11:0] RegCntDescError = 12'h5C;
  localparam logic [11:0] RegCntRptError = 12'h60;
  localparam logic [11:0] RegCntStreamError = 12'h64;
  localparam logic [11:0] RegCntExpired = 12'h68;
  localparam logic [11:0] RegLaneErrors = 12'h010;

  localparam int unsigned RecSummary = 2;
  localparam int unsigned StatusOverrun = 4;
  localparam logic [7:0] IrqOverrun = 8'h20;
  localparam logic [7:0] IrqWritten = 8'h01;

  // Cell 0 captures two repetitions at subframes 1 and 3, which fill its four halves with three
  // descriptor slots to spare, so the occasion of subframe 5 finds half 0 still waiting for its
  // transform. Occasions of one repetition each would run out of slots first.
  localparam int HeldCell = 0;
  localparam int unsigned FirstHeld = 1;
  localparam int unsigned OverrunSubframe = 5;

  ykp_tb_rng rng;

  // hold progress
  bit held;
  bit released;
  longint unsigned irq_rise_cycle;
  longint unsigned release_cycle;
  int unsigned written_at_release;
  bit other_irq_seen;

  initial begin
    rng = new(1);
    held = 0;
    released = 0;
    irq_rise_cycle = 0;
    release_cycle = 0;
    written_at_release = 0;
    other_irq_seen = 0;
  end

  // the other cell enables only the overrun bit, so its irq must stay low
  always @(posedge tb.clk) begin
    if (held && tb.rst_n && tb.irq[1-HeldCell]) other_irq_seen = 1;
  end

  // The overrun occasion ends with a lone summary, written ahead of the held occasions' records
  // because their transforms only start at the release. The held occasions keep the model's
  // records and have no latency bound.
  function automatic void expect_overrun(int cell_id, int unsigned subframe);
    rec_t rec;
    rec_t mask;
    int   found = 0;
    for (int k = scoreboard.expect_list[cell_id].record.size() - 1; k >= 0; k--) begin
      if (scoreboard.expect_list[cell_id].record[k][0][47:32] == subframe) begin
        rec = scoreboard.expect_list[cell_id].record[k];
        scoreboard.expect_list[cell_id].record.delete(k);
        scoreboard.expect_list[cell_id].mask.delete(k);
        scoreboard.expect_list[cell_id].line.delete(k);
        found = 1;
      end
    end
    if (!found) begin
      check_fail($sformatf("cell %0d has no expected record of subframe %0d", cell_id, subframe));
      return;
    end
    rec[0][8:0] = 9'(RecSummary);
    rec[1] = {41'h0, 7'd0, 1'b0, 7'd0, 5'd0, 3'(StatusOverrun)};
    rec[2] = '0;
    rec[3] = '0;
    mask = {64'h0, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_007F_7F07, 64'h00FF_FFFF_FFFF_03FF};
    scoreboard.expect_list[cell_id].record.push_front(rec);
    scoreboard.expect_list[cell_id].mask.push_front(mask);
    scoreboard.expect_list[cell_id].line.push_front(0);
    foreach (scoreboard.expect_list[cell_id].record[k])
    scoreboard.expect_list[cell_id].record[k][0][31:16] = 16'(k);
    for (int k = scoreboard.last_beats.size() - 1; k >= 0; k--) begin
      if (scoreboard.last_beats[k].cell_id == cell_id &&
          scoreboard.last_beats[k].subframe >= FirstHeld &&
          scoreboard.last_beats[k].subframe <= subframe)
        scoreboard.last_beats.delete(k);
    end
  endfunction

  task automatic hold_transforms();
    // The forward FFT transforms a half far faster than the front end fills the next three, so
    // the backlog that makes an overrun cannot be produced from the ports. Cell 0's job
    // handshake is held low until the overrun summary has been written.
    @(negedge tb.clk);
    force tb.u_dut.fft_job.ready[HeldCell] = 1'b0;
    held = 1;
    $display("[%0d] overrun: cell %0d transform jobs held", tb.cycle, HeldCell);

    while (!tb.irq[HeldCell] && !tb.u_radio.done && !tb.u_watchdog.fired) @(posedge tb.clk);
    irq_rise_cycle = tb.cycle;
    check_true("overrun: irq of the held cell rose while its transforms were held",
               tb.irq[HeldCell]);
    while (scoreboard.written[HeldCell] == 0 && !tb.u_radio.done && !tb.u_watchdog.fired)
      @(posedge tb.clk);

    // force and release fall between edges, so both ends of the handshake see the same ready
    @(negedge tb.clk);
    release tb.u_dut.fft_job.ready[HeldCell];
    released = 1;
    release_cycle = tb.cycle;
    written_at_release = scoreboard.written[HeldCell];
    $display("[%0d] overrun: irq rose at %0d, %0d record written, transform jobs released",
             tb.cycle, irq_rise_cycle, written_at_release);
    check_equal("overrun: records of the held cell before the release", written_at_release, 1);
  endtask

  // counters, status and interrupts
  task automatic end_checks();
    logic [31:0] data;
    int unsigned overruns;
    for (int c = 0; c < NumCells; c++) begin
      overruns = c == HeldCell ? 1 : 0;
      tb.reg_expect(CellBase[c] + RegCntOverrun, overruns, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_OVERRUN", c));
      tb.reg_expect(CellBase[c] + RegCntExpired, 0, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_EXPIRED", c));
      tb.reg_expect(CellBase[c] + RegCntDescError, 0, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_DESC_ERROR", c));
      tb.reg_expect(CellBase[c] + RegCntDropped, 0, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_DROPPED", c));
      tb.reg_expect(CellBase[c] + RegCntRptError, 0, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_RPT_ERROR", c));
      tb.reg_expect(CellBase[c] + RegCntStreamError, 0, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d CNT_STREAM_ERROR", c));
      tb.reg_expect(CellBase[c] + RegRringWr, scoreboard.written[c] & 16'hFFFF, 32'hFFFF_FFFF,
                    $sformatf("cell %0d RRING_WR against the write responses", c));
      tb.reg_expect(CellBase[c] + RegDringCons, tb.u_errors.desc_count[c], 32'hFFFF_FFFF, $sformatf(
                    "cell %0d DRING_CONS", c));
      tb.reg_expect(CellBase[c] + RegStatus, 32'h1, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d STATUS, enabled and no slot in use", c));
      tb.reg_expect(CellBase[c] + RegIrqStatus,
                    c == HeldCell ? IrqOverrun | IrqWritten : IrqWritten, 32'hFFFF_FFFF, $sformatf(
                    "cell %0d IRQ_STATUS", c));
      check_equal($sformatf("cell %0d records dropped", c), scoreboard.dropped[c], 0);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      tb.reg_expect(RegLaneErrors + 12'(4 * lane), 0, 32'hFFFF_FFFF, $sformatf(
                    "LANE_ERRORS%0d", lane));
    end

    // irq follows IRQ_ENABLE bit 5 alone
    @(negedge tb.clk);
    check_equal("irq with IRQ_ENABLE 0x20 on both cells", tb.irq, 2'b01 << HeldCell);
    check_true("irq of the other cell stayed low", !other_irq_seen);
    tb.reg_write(CellBase[HeldCell] + RegIrqEnable, 32'hDF);
    @(negedge tb.clk);
    check_equal("irq with the overrun bit masked", tb.irq[HeldCell], 1'b1);
    tb.reg_write(CellBase[HeldCell] + RegIrqStatus, 32'h01);
    @(negedge tb.clk);
    check_equal("irq with the overrun bit masked after W1C of bit 0", tb.irq[HeldCell], 1'b0);
    tb.reg_write(CellBase[HeldCell] + RegIrqEnable, 32'h20);
    @(negedge tb.clk);
    check_equal("irq with the overrun bit enabled again", tb.irq[HeldCell], 1'b1);
    tb.reg_write(CellBase[HeldCell] + RegIrqStatus, 32'(IrqOverrun));
    tb.reg_expect(CellBase[HeldCell] + RegIrqStatus, 0, 32'hFFFF_FFFF, "IRQ_STATUS after W1C");
    @(negedge tb.clk);
    check_equal("irq after W1C of the overrun bit", tb.irq, 2'b00);

    // the counter clears on a write
    tb.reg_write(CellBase[HeldCell] + RegCntOverrun, 32'h0);
    tb.reg_expect(CellBase[HeldCell] + RegCntOverrun, 0, 32'hFFFF_FFFF,
                  "CNT_OVERRUN cleared by a write");
  endtask

  task automatic test_overrun();
    rng = new(tb.seed ^ 32'h6b6b);
    if (!tb.u_errors.load_case()) return;
    tb.u_errors.end_defaults();
    expect_overrun(HeldCell, OverrunSubframe);
    tb.apply_reset(2 + rng.below(8));
    for (int c = 0; c < NumCells; c++) tb.reg_write(CellBase[c] + RegIrqEnable, 32'(IrqOverrun));

    fork
      hold_transforms();
    join_none
    tb.u_errors.run_stream(0);
    check_true("overrun: transform jobs released during the run", released);

    tb.wait_cycles(4096);
    tb.stop_all_threads();
    for (int c = 0; c < NumCells; c++) tb.drain_ring(c);
    tb.dump_state();
    end_checks();
    scoreboard.final_check();
  endtask

endmodule
