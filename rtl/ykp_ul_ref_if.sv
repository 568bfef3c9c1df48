interface ykp_ul_ref_if;
  import ykp_ul_pkg::*;

  // base sequence, one subcarrier per beat, restarted for every pass
  logic  valid;
  logic  ready;
  ref_t  value;
  logic  last;
  cell_t cell_id;

  modport refgen(output valid, input ready, output value, output last, output cell_id);
  modport chest(input valid, output ready, input value, input last, input cell_id);
endinterface
