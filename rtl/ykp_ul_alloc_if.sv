interface ykp_ul_alloc_if;
  import ykp_ul_pkg::*;

  // allocation lookup; rsp follows req by exactly two cycles

  logic req_valid;
  cell_t req_cell;
  logic [DescSlotW-1:0] req_desc_slot;
  logic [AllocW-1:0] req_alloc;

  logic rsp_valid;
  alloc_t rsp_alloc;

  modport sched(
      output req_valid,
      output req_cell,
      output req_desc_slot,
      output req_alloc,
      input rsp_valid,
      input rsp_alloc
  );
  modport host(
      input req_valid,
      input req_cell,
      input req_desc_slot,
      input req_alloc,
      output rsp_valid,
      output rsp_alloc
  );
endinterface
