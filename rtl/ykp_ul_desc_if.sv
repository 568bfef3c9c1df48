interface ykp_ul_desc_if;
  import ykp_ul_pkg::*;

  // descriptor handed from the host to the scheduler
  logic valid;
  logic ready;
  cell_t cell_id;
  logic [DescSlotW-1:0] desc_slot;
  logic [RingIdxW-1:0] desc_index;
  logic desc_error;
  tag_t tag;
  addr_t grid_addr;
  logic [StrideW-1:0] stride;
  logic ext_cp;
  logic [AllocCountW-1:0] alloc_count;

  // slot returned once the descriptor's last record is queued
  logic release_valid;
  cell_t release_cell;
  logic [DescSlotW-1:0] release_slot;

  modport host(
      output valid,
      input ready,
      output cell_id,
      output desc_slot,
      output desc_index,
      output desc_error,
      output tag,
      output grid_addr,
      output stride,
      output ext_cp,
      output alloc_count,
      input release_valid,
      input release_cell,
      input release_slot
  );
  modport sched(
      input valid,
      output ready,
      input cell_id,
      input desc_slot,
      input desc_index,
      input desc_error,
      input tag,
      input grid_addr,
      input stride,
      input ext_cp,
      input alloc_count,
      output release_valid,
      output release_cell,
      output release_slot
  );
endinterface
