interface ykp_item_if;
  import ykp_pkg::*;

  logic  valid;
  logic  ready;
  item_t item;

  // discard every item of one occasion already in the correlator
  logic  kill;
  cell_t kill_cell;
  slot_t kill_slot;

  modport sched(
      output valid,
      output item,
      input ready,
      output kill,
      output kill_cell,
      output kill_slot
  );
  modport corr(input valid, input item, output ready, input kill, input kill_cell, input kill_slot);
  modport mon(input valid, input item, input ready, input kill, input kill_cell, input kill_slot);
endinterface
