interface ykp_ul_ctl_if;
  import ykp_ul_pkg::*;

  // per-cell abort, held from the abort write until the abort completes
  // verilator lint_off SYMRSVDWORD
  // the name only matches a C library function, which the generated model prefixes
  logic [NumCells-1:0] abort;
  // verilator lint_on SYMRSVDWORD

  // work of a cell held by each unit; the abort completes when all are low
  logic [NumCells-1:0] sched_busy;
  logic [NumCells-1:0] rd_busy;
  logic [NumCells-1:0] ref_busy;
  logic [NumCells-1:0] chest_busy;
  logic [NumCells-1:0] mmse_busy;
  logic [NumCells-1:0] eq_busy;
  logic [NumCells-1:0] wr_busy;

  // configuration from the registers
  logic [NumCells-1:0][BudgetW-1:0] budget;
  logic [NumCells-1:0][CellWeightW-1:0] weight;
  logic [NumCells-1:0][NoiseW-1:0] noise_floor;
  addr_t [NumCells-1:0] rring_base;
  logic [NumCells-1:0][RingLog2W-1:0] rring_log2;
  logic [NumCells-1:0][RingIdxW-1:0] rring_rd;
  logic [NumCells-1:0][RingIdxW-1:0] rring_wr;

  modport host(
      output abort,
      input sched_busy,
      input rd_busy,
      input ref_busy,
      input chest_busy,
      input mmse_busy,
      input eq_busy,
      input wr_busy,
      output budget,
      output weight,
      output noise_floor,
      output rring_base,
      output rring_log2,
      output rring_rd,
      input rring_wr
  );
  modport sched(input abort, output sched_busy, input budget, input weight, input noise_floor);
  modport rd(input abort, output rd_busy);
  modport refgen(input abort, output ref_busy);
  modport chest(input abort, output chest_busy);
  modport mmse(input abort, output mmse_busy);
  modport eq(input abort, output eq_busy);
  modport wr(
      input abort,
      output wr_busy,
      input rring_base,
      input rring_log2,
      input rring_rd,
      output rring_wr
  );
endinterface
