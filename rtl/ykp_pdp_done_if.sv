interface ykp_pdp_done_if;
  import ykp_pkg::*;

  logic valid;
  logic ready;
  pdp_done_t done;

  modport corr(output valid, output done, input ready);
  modport det(input valid, input done, output ready);
  modport mon(input valid, input done, input ready);
endinterface
