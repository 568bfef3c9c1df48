interface ykp_ul_item_if;
  import ykp_ul_pkg::*;

  // one item to every pipeline unit at once; it moves when all are ready
  logic  valid;
  item_t item;
  logic  rd_ready;
  logic  ref_ready;
  logic  chest_ready;
  logic  mmse_ready;
  logic  eq_ready;
  logic  wr_ready;

  logic  fire;
  assign fire = valid && rd_ready && ref_ready && chest_ready && mmse_ready && eq_ready && wr_ready;

  modport sched(
      output valid,
      output item,
      input fire,
      input rd_ready,
      input ref_ready,
      input chest_ready,
      input mmse_ready,
      input eq_ready,
      input wr_ready
  );
  modport rd(input valid, input item, input fire, output rd_ready);
  modport refgen(input valid, input item, input fire, output ref_ready);
  modport chest(input valid, input item, input fire, output chest_ready);
  modport mmse(input valid, input item, input fire, output mmse_ready);
  modport eq(input valid, input item, input fire, output eq_ready);
  modport wr(input valid, input item, input fire, output wr_ready);
  modport mon(
      input valid,
      input item,
      input fire,
      input rd_ready,
      input ref_ready,
      input chest_ready,
      input mmse_ready,
      input eq_ready,
      input wr_ready
  );
endinterface
