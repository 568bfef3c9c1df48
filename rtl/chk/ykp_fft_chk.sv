module ykp_fft_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NumCells-1:0] job_valid,
    input logic [NumCells-1:0] job_ready,
    input fft_job_t [NumCells-1:0] job_job,
    input logic done_valid,
    input logic done_ready,
    input fft_done_t done_done,
    input logic read_req,
    input logic write_req,
    input logic read_bank,
    input logic write_bank,
    input logic [1:0] open_jobs,
    input logic [NumCells-1:0] cell_abort,
    input logic [NumCells-1:0] queue_push,
    input logic [NumCells-1:0] queue_pop,
    input logic [NumCells-1:0] queue_empty,
    input logic start,
    input logic complete_now,
    input logic port0_en,
    input logic port1_en,
    input logic port0_we,
    input logic port1_we,
    input logic write_last,
    input cell_t write_cell,
    input logic core_saturated,
    input logic [NumCells-1:0] stat_sat
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // job handshake, per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_job_held :
    assert property (job_valid[c] && !job_ready[c] |=> job_valid[c] && $stable(job_job[c]));
    a_job_peak_width :
    assert property (job_valid[c] |-> !job_job[c].peak[0][SampleW-1]
        && !job_job[c].peak[1][SampleW-1] && !job_job[c].peak[2][SampleW-1]
        && !job_job[c].peak[3][SampleW-1]);
  end

  // done handshake
  a_done_held :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done_done));

  // a bank is read or written, never both in one cycle
  a_bank_single :
  assert property (read_req && write_req |-> read_bank != write_bank);
  a_open_bound :
  assert property (open_jobs <= 2'd2);

  // no job of an aborting cell starts, and its queued jobs leave within DropBound cycles of the
  // later of the abort's start, its last job taken and the end of its last transform
  localparam int unsigned DropBound = 32;
  for (genvar c = 0; c < NumCells; c++) begin : g_drop
    logic [$clog2(DropBound):0] since_q;
    logic abort_q;

    always_ff @(posedge clk) begin
      if (!rst_n) abort_q <= 1'b0;
      else abort_q <= cell_abort[c];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !cell_abort[c] || !abort_q || queue_push[c]
          || (complete_now && write_cell == cell_t'(c))) begin
        since_q <= '0;
      end else if (since_q != ($clog2(DropBound) + 1)'(DropBound)) begin
        since_q <= since_q + 1'b1;
      end
    end

    a_no_abort_start :
    assert property (!(start && queue_pop[c] && cell_abort[c]));

    a_drop_bound :
    assert property (cell_abort[c] && since_q == ($clog2(DropBound) + 1)'(DropBound)
        |-> queue_empty[c]);

    c_drop :
    cover property (cell_abort[c] && queue_pop[c]);
  end

  // one pulse per saturated block, for its cell, with the write of its last word
  for (genvar c = 0; c < NumCells; c++) begin : g_sat
    a_sat_pulse :
    assert property (stat_sat[c] == $past(
        write_last && core_saturated && write_cell == cell_t'(c)
    ));
  end
  a_sat_single :
  assert property ($onehot0(stat_sat));
  a_sat_only_last :
  assert property (core_saturated |-> write_last);
  c_sat :
  cover property (stat_sat != '0);

  c_both_ports :
  cover property (port0_en && port1_en && (port0_we != port1_we));
  c_done_stall :
  cover property (done_valid && !done_ready);

endmodule

bind ykp_fft ykp_fft_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_job(job.job),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done_done(done.done),
    .read_req(read_req),
    .write_req(write_req),
    .read_bank(antenna_q[0]),
    .write_bank(wctx.antenna[0]),
    .open_jobs(open_jobs),
    .cell_abort(job.cell_abort),
    .queue_push(job_push),
    .queue_pop(u_queue.pop),
    .queue_empty(u_queue.queue_empty),
    .start(start_job),
    .complete_now(complete_now),
    .port0_en(port0.en),
    .port1_en(port1.en),
    .port0_we(port0.we),
    .port1_we(port1.we),
    .write_last(write_last),
    .write_cell(wctx.cell_id),
    .core_saturated(core_out_saturated),
    .stat_sat(stat.sat)
);
