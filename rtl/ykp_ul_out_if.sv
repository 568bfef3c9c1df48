interface ykp_ul_out_if;
  import ykp_ul_pkg::*;

  // equalized output bursts: address with the first beat, four symbols of one layer per beat
  logic  valid;
  logic  ready;
  beat_t data;
  addr_t addr;
  logic  first;
  logic  last;
  logic  item_last;
  cell_t cell_id;

  modport eq(
      output valid,
      input ready,
      output data,
      output addr,
      output first,
      output last,
      output item_last,
      output cell_id
  );
  modport wr(
      input valid,
      output ready,
      input data,
      input addr,
      input first,
      input last,
      input item_last,
      input cell_id
  );
  modport mon(
      input valid,
      input ready,
      input data,
      input addr,
      input first,
      input last,
      input item_last,
      input cell_id
  );
endinterface
