interface ykp_ul_est_if;
  import ykp_ul_pkg::*;

  // estimator figures of one item for its record
  logic  valid;
  logic  ready;
  est_t  est;
  cell_t cell_id;

  modport chest(output valid, input ready, output est, output cell_id);
  modport wr(input valid, output ready, input est, input cell_id);
endinterface
