interface ykp_slot_if;
  import ykp_pkg::*;

  occ_cfg_t [NumCells-1:0][NumSlots-1:0] cfg;

  // root list lookup, data one cycle after the address
  cell_t root_cell;
  slot_t root_slot;
  root_pos_t root_pos;
  root_t root_data;

  modport host(output cfg, input root_cell, input root_slot, input root_pos, output root_data);
  modport sched(input cfg, output root_cell, output root_slot, output root_pos, input root_data);
  modport reader(input cfg);
endinterface
