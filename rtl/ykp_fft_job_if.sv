interface ykp_fft_job_if;
  import ykp_pkg::*;

  logic [NumCells-1:0] valid;
  logic [NumCells-1:0] ready;
  fft_job_t [NumCells-1:0] job;

  // queued jobs of an aborting cell are dropped
  logic [NumCells-1:0] cell_abort;

  modport fe(output valid, output job, output cell_abort, input ready);
  modport fft(input valid, input job, input cell_abort, output ready);
  modport mon(input valid, input job, input cell_abort, input ready);
endinterface
