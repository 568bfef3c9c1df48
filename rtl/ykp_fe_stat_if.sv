interface ykp_fe_stat_if;
  import ykp_pkg::*;

  // one-cycle event pulses for the host counters
  logic [NumLanes-1:0] lane_error;
  logic [NumCells-1:0] stream_error;
  logic [NumCells-1:0] overrun;

  modport fe(output lane_error, output stream_error, output overrun);
  modport host(input lane_error, input stream_error, input overrun);
endinterface
