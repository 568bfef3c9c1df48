interface ykp_fft_done_if;
  import ykp_pkg::*;

  logic valid;
  logic ready;
  fft_done_t done;

  // cells with an occasion in correlation, for the transform order
  logic [NumCells-1:0] corr_busy;

  modport fft(output valid, output done, input ready, input corr_busy);
  modport sched(input valid, input done, output ready, output corr_busy);
  modport mon(input valid, input done, input ready, input corr_busy);
endinterface
