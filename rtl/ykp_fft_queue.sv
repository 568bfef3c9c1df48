module ykp_fft_queue
  import ykp_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned OpenMax = 2,
    parameter int unsigned RecordDepth = 4,
    localparam int unsigned OpenW = $clog2(OpenMax + 1),
    localparam int unsigned HeldW = $clog2(RecordDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // jobs from the front end, taken when the queue has room
    input  logic     [NumCells-1:0] push,
    input  fft_job_t [NumCells-1:0] push_job,
    output logic     [NumCells-1:0] room,
    input  logic     [NumCells-1:0] cell_abort,
    input  logic     [NumCells-1:0] corr_busy,

    // transform and result queue
    input  logic             idle,
    input  logic             complete_now,
    input  logic             done_pop,
    input  logic             done_pop_drop,
    output logic             start,
    output fft_job_t         start_job,
    output logic             drop,
    output fft_job_t         drop_job,
    output logic [OpenW-1:0] open_jobs
);

  localparam int unsigned TicketW = 4;

  typedef struct packed {
    logic [TicketW-1:0] ticket;
    fft_job_t job;
  } queued_t;

  logic [TicketW-1:0] ticket_q;
  logic [NumCells-1:0] pop;
  logic [NumCells-1:0] queue_empty;
  logic [NumCells-1:0] queue_full;
  logic [NumCells-1:0] live;
  logic [NumCells-1:0] doomed;
  queued_t [NumCells-1:0] queue_in;
  queued_t [NumCells-1:0] queue_head;
  logic [TicketW-1:0] age;
  logic cell0_older;
  logic pick;
  logic drop_pick;
  logic [OpenW-1:0] open_q;
  logic [HeldW-1:0] held_q;

  // queues with arrival tickets
  assign queue_in[0] = '{ticket: ticket_q, job: push_job[0]};
  assign queue_in[1] = '{ticket: ticket_q + TicketW'(push[0]), job: push_job[1]};

  always_ff @(posedge clk) begin
    if (!rst_n) ticket_q <= '0;
    else ticket_q <= ticket_q + TicketW'(push[0]) + TicketW'(push[1]);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_queue
    assign room[c] = !queue_full[c];

    ykp_fft_fifo #(
        .Depth(QueueDepth),
        .Width($bits(queued_t))
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push[c]),
        .wdata(queue_in[c]),
        .pop  (pop[c]),
        .rdata(queue_head[c]),
        .empty(queue_empty[c]),
        .full (queue_full[c])
    );
  end

  // jobs of an aborting cell are never started
  assign live   = ~queue_empty & ~cell_abort;
  assign doomed = ~queue_empty & cell_abort;

  // a cell with nothing in correlation goes first, otherwise the older job
  assign age = queue_head[0].ticket - queue_head[1].ticket;
  assign cell0_older = age[TicketW-1];

  always_comb begin
    if (!live[0]) pick = 1'b1;
    else if (!live[1]) pick = 1'b0;
    else if (corr_busy[0] != corr_busy[1]) pick = corr_busy[0];
    else pick = !cell0_older;
  end

  // A doomed job leaves the queue in one cycle and reports like a finished transform, so that
  // its half reaches the scheduler, which frees it. The result register is shared with real
  // completions, which go first.
  assign drop_pick = !doomed[0];
  assign drop = doomed != '0 && held_q < HeldW'(RecordDepth) && !complete_now;
  assign start = idle && live != '0 && open_q < OpenW'(OpenMax) && held_q < HeldW'(RecordDepth)
      && !drop;

  assign pop[0] = (start && !pick) || (drop && !drop_pick);
  assign pop[1] = (start && pick) || (drop && drop_pick);

  assign start_job = queue_head[pick].job;
  assign drop_job = queue_head[drop_pick].job;

  // transforms started and not yet reported, and results of either kind not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      held_q <= '0;
    end else begin
      open_q <= open_q + OpenW'(start) - OpenW'(done_pop && !done_pop_drop);
      held_q <= held_q + HeldW'(start || drop) - HeldW'(done_pop);
    end
  end

  assign open_jobs = open_q;

endmodule
