interface ykp_release_if;
  import ykp_pkg::*;

  // PDP buffer read out by the detector
  logic  buf_free;
  cell_t buf_cell;
  logic  buf_index;

  // occasion summary produced, descriptor slot returned
  logic  slot_free;
  cell_t slot_cell;
  slot_t slot_index;

  modport det(
      output buf_free,
      output buf_cell,
      output buf_index,
      output slot_free,
      output slot_cell,
      output slot_index
  );
  modport sched(
      input buf_free,
      input buf_cell,
      input buf_index,
      input slot_free,
      input slot_cell,
      input slot_index
  );
  modport host(input slot_free, input slot_cell, input slot_index);
endinterface
