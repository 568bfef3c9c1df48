interface ykp_fft_stat_if;
  import ykp_pkg::*;

  // one-cycle pulse per antenna block with a saturated value
  logic [NumCells-1:0] sat;

  modport fft(output sat);
  modport host(input sat);
endinterface
