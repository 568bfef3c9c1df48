interface ykp_cap_evt_if;
  import ykp_pkg::*;

  logic valid;
  logic ready;
  cap_evt_t evt;

  modport fe(output valid, output evt, input ready);
  modport sched(input valid, input evt, output ready);
  modport mon(input valid, input evt, input ready);
endinterface
