// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_rec_mon (
    input logic                   clk,
    input logic                   rst_n,
    input longint unsigned        cycle,
    input logic            [ 0:0] awid,
    input logic            [39:0] awaddr,
    input logic                   awvalid,
    input logic                   awready,
    input logic            [63:0] wdata,
    input logic                   wlast,
    input logic                   wvalid,
    input logic                   wready,
    input logic            [ 0:0] bid,
    input logic            [ 1:0] bresp,
    input logic                   bvalid,
    input logic                   bready
);

  import ykp_tb_pkg::*;

  typedef struct {
    logic [0:0] id;
    logic [39:0] address;
    longint unsigned raised;
  } head_t;

  typedef struct {
    logic [39:0] address;
    rec_t rec;
    int unsigned beats;
    longint unsigned raised;
  } pending_t;

  // every answered write of a cell, in answer order, with the cycle its awvalid rose
  typedef struct {
    logic [39:0] address;
    rec_t rec;
    longint unsigned raised;
    longint unsigned answered;
    logic [1:0] resp;
    bit counted;
  } answer_t;

  answer_t answers[2][$];
  longint unsigned raise_cycle;

  head_t aw_queue[$];
  rec_t w_queue[$];
  int unsigned w_count_queue[$];
  rec_t w_open;
  int unsigned w_beat;
  pending_t wait_b[2][$];
  int unsigned responses[2];
  int unsigned outstanding[2];
  int unsigned sent[2];
  int unsigned skip[2];
  int unsigned rewritten[2];
  bit aw_wait;

  initial begin
    w_beat = 0;
    aw_wait = 0;
    for (int id = 0; id < 2; id++) begin
      responses[id] = 0;
      outstanding[id] = 0;
      sent[id] = 0;
      skip[id] = 0;
      rewritten[id] = 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_count_queue.delete();
      wait_b[0].delete();
      wait_b[1].delete();
      answers[0].delete();
      answers[1].delete();
      for (int id = 0; id < 2; id++) begin
        outstanding[id] = 0;
        sent[id] = 0;
        skip[id] = 0;
      end
      w_beat = 0;
      aw_wait = 0;
    end else begin
      // writes whose address has been raised, up to and including this cycle
      if (awvalid && !aw_wait) begin
        sent[awid]++;
        raise_cycle = cycle;
      end
      aw_wait = awvalid && !awready;
      if (awvalid && awready) begin
        head_t head;
        head.id = awid;
        head.address = awaddr;
        head.raised = raise_cycle;
        aw_queue.push_back(head);
      end
      if (wvalid && wready) begin
        if (w_beat < RecWords) w_open[w_beat] = wdata;
        w_beat++;
        if (wlast) begin
          w_queue.push_back(w_open);
          w_count_queue.push_back(w_beat);
          w_beat = 0;
          w_open = '0;
        end
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        head_t head;
        pending_t pending;
        head = aw_queue.pop_front();
        pending.address = head.address;
        pending.rec = w_queue.pop_front();
        pending.beats = w_count_queue.pop_front();
        pending.raised = head.raised;
        wait_b[head.id].push_back(pending);
      end
      if (awvalid && awready && scoreboard != null && scoreboard.writes_allowed != 0) begin
        if (outstanding[awid] >= scoreboard.writes_allowed)
          check_fail($sformatf("cell %0d: record write issued with %0d outstanding, at most %0d",
                               awid, outstanding[awid], scoreboard.writes_allowed));
      end
      if (awvalid && awready) outstanding[awid]++;
      if (bvalid && bready && outstanding[bid] != 0) outstanding[bid]--;
      // An error response loses its record, and the writes of the cell raised up to that cycle
      // are written again from its slot, so their own responses do not count.
      if (bvalid && bready) begin
        if (wait_b[bid].size() == 0) begin
          check_fail($sformatf("B: response on ID %0d with no write complete", bid));
        end else begin
          pending_t pending;
          answer_t answer;
          pending = wait_b[bid].pop_front();
          responses[bid]++;
          answer.address = pending.address;
          answer.rec = pending.rec;
          answer.raised = pending.raised;
          answer.answered = cycle;
          answer.resp = bresp;
          answer.counted = skip[bid] == 0;
          answers[bid].push_back(answer);
          if (skip[bid] != 0) begin
            skip[bid]--;
            rewritten[bid]++;
            $display("[%0d] cell %0d response to the write of seq %0d at 0x%0h skipped, the record is written again",
                     cycle, bid, pending.rec[0][31:16], pending.address);
          end else begin
            if (bresp != 2'b00) begin
              skip[bid] = sent[bid] - 1;
              $display("[%0d] cell %0d error response with %0d writes raised behind it", cycle, bid,
                       skip[bid]);
              if (scoreboard != null && scoreboard.errors_behind != 0) begin
                scoreboard.errors_behind_seen++;
                if (skip[bid] < scoreboard.errors_behind)
                  check_fail($sformatf("cell %0d error response with %0d writes behind it, at least %0d wanted",
                                       bid, skip[bid], scoreboard.errors_behind));
              end
            end
            if (scoreboard != null)
              scoreboard.record_written(int'(bid), longint'(pending.address), pending.rec,
                                        bresp != 2'b00, cycle);
          end
        end
        if (sent[bid] != 0) sent[bid]--;
      end
    end
  end

  function automatic int unsigned in_flight();
    return aw_queue.size() + w_queue.size() + wait_b[0].size() + wait_b[1].size();
  endfunction

endmodule
