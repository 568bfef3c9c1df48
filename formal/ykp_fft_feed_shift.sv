module ykp_fft_feed_shift
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NumCells-1:0] job_valid,
    input fft_job_t [NumCells-1:0] job,
    input logic [NumCells-1:0] job_abort,
    input logic done_ready,
    input logic [NumCells-1:0] corr_busy,
    input half_state_e [NumCells-1:0][NumHalves-1:0] state,
    input logic [WordW-1:0] rdata0,
    input logic [WordW-1:0] rdata1
);

  ykp_fft_job_if job_if ();
  ykp_fft_done_if done_if ();
  ykp_half_if half ();
  ykp_smem_port_if port0 ();
  ykp_smem_port_if port1 ();
  ykp_fft_stat_if stat ();

  always_comb begin
    job_if.valid = job_valid;
    job_if.job = job;
    job_if.cell_abort = job_abort;
    done_if.ready = done_ready;
    done_if.corr_busy = corr_busy;
    half.state = state;
    port0.rdata = rdata0;
    port1.rdata = rdata1;
  end

  ykp_fft u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (job_if.fft),
      .done (done_if.fft),
      .half (half.fft),
      .port0(port0.master),
      .port1(port1.master),
      .stat (stat.fft)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // the shift register as a load in every cycle without a context push would hold it
  logic signed [4:0] other_q;
  always_ff @(posedge clk) begin
    if (!u_fft.ctx_push) other_q <= u_fft.shifts_q[u_fft.antenna_q];
  end

  // the core reads its shift input only with the first sample of a block
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      ap_same_shift : assert (!u_fft.core_in_first || u_fft.feed_shift_q == other_q);
      cp_first_sample : cover (u_fft.core_in_first);
    end
  end

endmodule
