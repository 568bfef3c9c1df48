interface ykp_ul_rdstat_if;
  import ykp_ul_pkg::*;

  // read status of each item, in item order, once its last grid beat has returned
  logic  valid;
  logic  ready;
  cell_t cell_id;
  logic  error;

  modport rd(output valid, input ready, output cell_id, output error);
  modport wr(input valid, output ready, input cell_id, input error);
endinterface
