interface ykp_sched_ctl_if;
  import ykp_pkg::*;

  logic [NumCells-1:0][WeightW-1:0] weight;
  logic [NumCells-1:0] abort;

  // occasions expired by budget, reclaim or the two-in-processing rule
  logic [NumCells-1:0] expired;

  modport host(output weight, output abort, input expired);
  modport sched(input weight, input abort, output expired);
endinterface
