interface ykp_rec_if;
  import ykp_pkg::*;

  // records from the detector are never refused
  logic det_valid;
  cell_t det_cell;
  record_t det_rec;

  // descriptor error records from the host
  logic host_valid;
  logic host_ready;
  cell_t host_cell;
  record_t host_rec;

  modport det(output det_valid, output det_cell, output det_rec);
  modport host(output host_valid, output host_cell, output host_rec, input host_ready);
  modport rpt(
      input det_valid,
      input det_cell,
      input det_rec,
      input host_valid,
      input host_cell,
      input host_rec,
      output host_ready
  );
endinterface
