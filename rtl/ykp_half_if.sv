interface ykp_half_if;
  import ykp_pkg::*;

  half_state_e [NumCells-1:0][NumHalves-1:0] state;

  // front end: take a half (FREE or CORRELATE to CAPTURE)
  logic fe_take;
  cell_t fe_take_cell;
  half_t fe_take_half;

  // front end: capture complete (CAPTURE to TRANSFORM)
  logic fe_done;
  cell_t fe_done_cell;
  half_t fe_done_half;

  // front end: capture dropped (CAPTURE to FREE)
  logic fe_free;
  cell_t fe_free_cell;
  half_t fe_free_half;

  // forward FFT: spectra stored (TRANSFORM to CORRELATE)
  logic fft_done;
  cell_t fft_done_cell;
  half_t fft_done_half;

  // scheduler: occasion finished (CORRELATE to FREE)
  logic sched_free;
  cell_t sched_free_cell;
  half_t sched_free_half;

  modport smem(
      output state,
      input fe_take,
      input fe_take_cell,
      input fe_take_half,
      input fe_done,
      input fe_done_cell,
      input fe_done_half,
      input fe_free,
      input fe_free_cell,
      input fe_free_half,
      input fft_done,
      input fft_done_cell,
      input fft_done_half,
      input sched_free,
      input sched_free_cell,
      input sched_free_half
  );

  modport fe(
      input state,
      output fe_take,
      output fe_take_cell,
      output fe_take_half,
      output fe_done,
      output fe_done_cell,
      output fe_done_half,
      output fe_free,
      output fe_free_cell,
      output fe_free_half
  );

  modport fft(input state, output fft_done, output fft_done_cell, output fft_done_half);

  modport sched(
      input state,
      input fe_take,
      input fe_take_cell,
      input fe_take_half,
      output sched_free,
      output sched_free_cell,
      output sched_free_half
  );

  modport mon(
      input state,
      input fe_take,
      input fe_take_cell,
      input fe_take_half,
      input fe_done,
      input fe_done_cell,
      input fe_done_half,
      input fe_free,
      input fe_free_cell,
      input fe_free_half,
      input fft_done,
      input fft_done_cell,
      input fft_done_half,
      input sched_free,
      input sched_free_cell,
      input sched_free_half
  );
endinterface
