interface ykp_rpt_ctl_if;
  import ykp_pkg::*;

  // ring registers
  logic [NumCells-1:0][AxiAddrW-1:0] ring_base;
  logic [NumCells-1:0][RingLog2W-1:0] ring_log2;
  logic [NumCells-1:0][RingIdxW-1:0] rd_index;
  logic [NumCells-1:0][RingIdxW-1:0] wr_index;

  // cells with an abort in progress
  logic [NumCells-1:0] cell_abort;

  // one-cycle event pulses
  logic [NumCells-1:0] written;
  logic [NumCells-1:0] dropped;
  logic [NumCells-1:0] axi_error;

  // writes issued and not yet answered
  logic [NumCells-1:0] wr_pending;

  modport host(
      output ring_base,
      output ring_log2,
      output rd_index,
      output cell_abort,
      input wr_index,
      input written,
      input dropped,
      input axi_error,
      input wr_pending
  );
  modport rpt(
      input ring_base,
      input ring_log2,
      input rd_index,
      input cell_abort,
      output wr_index,
      output written,
      output dropped,
      output axi_error,
      output wr_pending
  );
endinterface
