module ykp_det_chk
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_pdp_done_if.det done,
    ykp_pdp_rd_if.det pdp_rd,
    ykp_release_if.det releases,
    ykp_rec_if.det rec,
    input pdp_done_t job_q,
    input logic [GuardW-1:0] guard_q,
    input logic [GuardW-1:0] guard_cfg_q,
    input strong_t [1:0] strongest_q,
    input logic [WindowCountW-1:0] windows_q,
    input logic [CountPtsW-1:0] noise_count_q,
    input logic lane_init
);

  localparam int unsigned RootLimit = 800;
  localparam int unsigned CycleW = 12;

  // one root or token in flight, its buffer released once
  logic busy_q;
  logic root_q;
  logic buf_pending_q;
  logic [CycleW-1:0] root_cycles_q;
  logic accept;

  assign accept = done.valid && done.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      root_q <= 1'b0;
      buf_pending_q <= 1'b0;
      root_cycles_q <= '0;
    end else begin
      if (accept) begin
        busy_q <= 1'b1;
        root_q <= (done.done.kind == ItemIfft);
        buf_pending_q <= (done.done.kind == ItemIfft);
        root_cycles_q <= '0;
      end else if (busy_q) begin
        root_cycles_q <= root_cycles_q + 1'b1;
        if (done.ready) busy_q <= 1'b0;
      end
      if (releases.buf_free) buf_pending_q <= 1'b0;
    end
  end

  // records of a root come in increasing preamble order
  logic [RootPosW:0] last_preamble_q;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) last_preamble_q <= '1;
    else if (rec.det_valid && rec.det_rec.rec_type == RecDetection) begin
      last_preamble_q <= {1'b0, rec.det_rec.payload[0][RootPosW-1:0]};
    end
  end

  assert property (@(posedge clk) !rst_n |-> !done.ready)
  else $error("pdp_done taken during reset");

  // handshake and reads
  assert property (@(posedge clk) disable iff (!rst_n)
      done.valid && !done.ready |=> done.valid && $stable(
      done.done
  ))
  else $error("pdp_done dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      pdp_rd.en |-> (job_q.short_seq ? pdp_rd.addr < WordAddrW'(FftShort / 2) : 1'b1))
  else $error("pdp read beyond the short buffer");

  assert property (@(posedge clk) disable iff (!rst_n) pdp_rd.en |-> busy_q && root_q)
  else $error("pdp read without a root");

  // a pass reads every word once, starting the guard before the end of the buffer
  logic [  WordAddrW:0] half_words;
  logic [WordAddrW-1:0] guard_word;
  logic [WordAddrW-1:0] next_word_q;
  logic [  WordAddrW:0] pass_reads_q;

  assign half_words = job_q.short_seq ? (WordAddrW + 1)'(FftShort / 2) :
      (WordAddrW + 1)'(FftLong / 2);
  assign guard_word = (guard_q == '0) ? '0 : WordAddrW'(half_words - (WordAddrW + 1)'(guard_q));

  always_ff @(posedge clk) begin
    next_word_q <= ({1'b0, pdp_rd.addr} == half_words - 1'b1) ? '0 : pdp_rd.addr + 1'b1;
    if (!rst_n || !pdp_rd.en) pass_reads_q <= '0;
    else pass_reads_q <= pass_reads_q + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pdp_rd.en
  ) |-> pdp_rd.addr == guard_word)
  else $error("pass does not start at the guard word");

  assert property (@(posedge clk) disable iff (!rst_n) pdp_rd.en && $past(
      pdp_rd.en
  ) |-> pdp_rd.addr == next_word_q)
  else $error("pdp reads out of cyclic order");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pdp_rd.en
  ) |-> pass_reads_q == half_words)
  else $error("pass did not read each word once");

  // releases
  assert property (@(posedge clk) disable iff (!rst_n) releases.buf_free |-> buf_pending_q)
  else $error("buf_free without a root whose buffer is held");

  assert property (@(posedge clk) disable iff (!rst_n) done.ready && busy_q |-> !buf_pending_q)
  else $error("root finished without releasing its buffer");

  assert property (@(posedge clk) disable iff (!rst_n) releases.slot_free |-> $past(
      rec.det_valid
  ) && $past(
      rec.det_rec.rec_type
  ) == RecSummary)
  else $error("slot_free not preceded by a summary");

  assert property (@(posedge clk) disable iff (!rst_n) releases.buf_free |=> !releases.buf_free)
  else $error("buf_free longer than one cycle");

  // records
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rec.det_valid))
  else $error("record valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec.det_valid && rec.det_rec.rec_type == RecDetection |->
      rec.det_rec.payload[0][RootPosW-1:0] > last_preamble_q[RootPosW-1:0] || last_preamble_q[RootPosW])
  else $error("detections out of preamble order");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec.det_valid && rec.det_rec.rec_type == RecDetection |->
      noise_count_q != '0 && rec.det_rec.payload[1][PdpW-1:0] != '0)
  else $error("detection without a noise estimate or with a zero peak");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec.det_valid |-> rec.det_rec.rec_type inside {RecDetection, RecSummary})
  else $error("unexpected record type from the detector");

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_init |-> windows_q <= WindowCountW'(MaxWindows))
  else $error("window count above the table size");

  assert property (@(posedge clk) disable iff (!rst_n) pdp_rd.en |-> $stable(guard_q))
  else $error("guard changed during a pass");

  assert property (@(posedge clk) disable iff (!rst_n) pdp_rd.en |-> guard_q <= guard_cfg_q)
  else $error("guard above its register field");

  // the two strongest windows are distinct and in order
  assert property (@(posedge clk) disable iff (!rst_n)
      strongest_q[1].rank.valid |-> strongest_q[0].rank.valid &&
      strongest_q[0].rank.index != strongest_q[1].rank.index &&
      stronger(
      strongest_q[0].rank, strongest_q[1].rank
  ))
  else $error("strongest windows out of order");

  // cycle budget per long root
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q && root_q && !job_q.short_seq |-> root_cycles_q < CycleW'(RootLimit))
  else $error("root took more than %0d cycles", RootLimit);

  logic unused_job;
  assign unused_job = ^{job_q, strongest_q[0].position, strongest_q[1].position};

endmodule

bind ykp_det ykp_det_chk u_chk (.*);
