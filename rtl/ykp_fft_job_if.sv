interface ykp_fft_job_if;
  import ykp_pkg::*;

  logic [NumCells-1:0] valid;
  logic [NumCells-1:0] ready;
  fft_job_t [NumCells-1:0] job;

  modport fe(output valid, output job, input ready);
  modport fft(input valid, input job, output ready);
  modport mon(input valid, input job, input ready);
endinterface
