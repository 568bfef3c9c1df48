module ykp_host_abort_queue
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumCells-1:0] cell_abort,
    input logic [NumCells-1:0] job_valid,
    input fft_job_t [NumCells-1:0] job,
    input logic [NumCells-1:0] corr_busy,
    input logic transform_idle,
    input logic transform_end,
    input cell_t transform_cell,
    input logic result_drop
);

  localparam int unsigned DropBound = 32;
  localparam int unsigned SinceW = $clog2(DropBound) + 1;
  localparam int unsigned ResultDepth = 4;

  logic [NumCells-1:0] room;
  logic [NumCells-1:0] push;
  logic start;
  fft_job_t start_job;
  logic drop;
  fft_job_t drop_job;
  logic [1:0] open_jobs;
  logic result_pop;
  logic end_q;
  logic [NumCells-1:0][1:0] running_q;
  logic [2:0] drops_held_q;
  logic [2:0] reals_held_q;

  assign push = job_valid & room;

  ykp_fft_queue #(
      .QueueDepth (4),
      .OpenMax    (2),
      .RecordDepth(ResultDepth)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_job     (job),
      .room         (room),
      .cell_abort   (cell_abort),
      .corr_busy    (corr_busy),
      .idle         (transform_idle),
      .complete_now (transform_end),
      .done_pop     (result_pop),
      .done_pop_drop(result_drop),
      .start        (start),
      .start_job    (start_job),
      .drop         (drop),
      .drop_job     (drop_job),
      .open_jobs    (open_jobs)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // A started transform ends at any later time, but not in two cycles running, and the scheduler
  // takes a result in every cycle that one is waiting, of either kind that is waiting. A job
  // exists only for a half in TRANSFORM, so a cell has at most four jobs queued or running, and no
  // capture starts while its cell aborts, so at most four jobs of the cell arrive during an abort.
  // An abort, once raised, stays until the cell has no job queued or running, as the host holds
  // it until the cell has drained.
  logic [NumCells-1:0] holds;
  logic [NumCells-1:0] abort_q;
  logic [NumCells-1:0][2:0] queued;
  logic [NumCells-1:0][2:0] late_jobs_q;

  for (genvar c = 0; c < NumCells; c++) begin : g_queued
    assign queued[c] = u_queue.g_queue[c].u_queue.count_q;
  end

  assign result_pop = rst_n && drops_held_q + reals_held_q != '0;

  always_comb begin
    if (transform_end) assume (running_q[transform_cell] != '0 && !end_q);
    if (result_pop) assume (result_drop ? drops_held_q != '0 : reals_held_q != '0);
    for (int c = 0; c < NumCells; c++) begin
      holds[c] = !u_queue.queue_empty[c] || running_q[c] != '0;
      if (abort_q[c] && holds[c]) assume (cell_abort[c]);
      if (job_valid[c]) begin
        assume (32'(queued[c]) + 32'(running_q[c]) < NumHalves);
        if (abort_q[c]) assume (late_jobs_q[c] < 3'(NumHalves));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q <= 1'b0;
      abort_q <= '0;
      late_jobs_q <= '0;
      running_q <= '0;
      drops_held_q <= '0;
      reals_held_q <= '0;
    end else begin
      end_q <= transform_end;
      abort_q <= cell_abort;
      for (int c = 0; c < NumCells; c++) begin
        if (!cell_abort[c]) late_jobs_q[c] <= '0;
        else if (abort_q[c] && push[c]) late_jobs_q[c] <= late_jobs_q[c] + 3'd1;
        running_q[c] <= running_q[c] + 2'(start && u_queue.pop[c])
            - 2'(transform_end && transform_cell == cell_t'(c));
      end
      drops_held_q <= drops_held_q + 3'(drop) - 3'(result_pop && result_drop);
      reals_held_q <= reals_held_q + 3'(transform_end) - 3'(result_pop && !result_drop);
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // cycles since the later of the abort's start, the cell's last job taken and the end of its
    // last transform
    logic [SinceW-1:0] since_q;
    logic dropped_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !cell_abort[c] || !abort_q[c] || push[c]
          || (transform_end && transform_cell == cell_t'(c))) begin
        since_q <= '0;
      end else if (since_q != SinceW'(DropBound)) begin
        since_q <= since_q + SinceW'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !cell_abort[c]) dropped_q <= 1'b0;
      else if (drop && u_queue.pop[c]) dropped_q <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        // no job of an aborting cell starts, and its queued jobs and their results leave within
        // the bound, so that only a transform already running keeps the cell owed
        ap_no_start : assert (!(start && u_queue.pop[c] && cell_abort[c]));
        ap_dropped : assert (!cell_abort[c] || since_q != SinceW'(DropBound) || u_queue.queue_empty[c]);
        ap_open_bound : assert (open_jobs <= 2'd2);
        cp_drop : cover (drop && u_queue.pop[c]);
        cp_drop_running : cover (drop && u_queue.pop[c] && running_q[c] != '0);
        cp_drained : cover (dropped_q && cell_abort[c] && !holds[c]);
      end
    end
  end

  logic unused_jobs;
  assign unused_jobs = ^{start_job, drop_job};

endmodule
