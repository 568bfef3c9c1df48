interface ykp_sched_ctl_if;
  import ykp_pkg::*;

  logic [NumCells-1:0][WeightW-1:0] weight;
  logic [NumCells-1:0] cell_abort;

  // occasions expired by budget, reclaim or the two-in-processing rule
  logic [NumCells-1:0] expired;

  // transforms still owed to occasions that have ended
  logic [NumCells-1:0] owed;

  modport host(output weight, output cell_abort, input expired, input owed);
  modport sched(input weight, input cell_abort, output expired, output owed);
endinterface
