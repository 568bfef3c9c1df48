interface ykp_ul_evt_if;
  import ykp_ul_pkg::*;

  // one-cycle events of the report writer, per cell, for counters and interrupts
  logic [NumCells-1:0] item_done;
  logic [NumCells-1:0] summary_written;
  logic [NumCells-1:0] desc_error;
  logic [NumCells-1:0] alloc_error;
  logic [NumCells-1:0] read_error;
  logic [NumCells-1:0] write_error;
  logic [NumCells-1:0] expired;
  logic [NumCells-1:0] dropped;
  logic [NumCells-1:0] report_error;

  modport wr(
      output item_done,
      output summary_written,
      output desc_error,
      output alloc_error,
      output read_error,
      output write_error,
      output expired,
      output dropped,
      output report_error
  );
  modport host(
      input item_done,
      input summary_written,
      input desc_error,
      input alloc_error,
      input read_error,
      input write_error,
      input expired,
      input dropped,
      input report_error
  );
endinterface
