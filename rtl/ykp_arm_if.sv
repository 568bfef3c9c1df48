interface ykp_arm_if;
  import ykp_pkg::*;

  // next occasion per cell, held until the front end takes it
  logic [NumCells-1:0] arm_valid;
  logic [NumCells-1:0] arm_ready;
  slot_t [NumCells-1:0] arm_slot;
  occ_cfg_t [NumCells-1:0] arm_cfg;

  // The offered occasion is late with and without a marker in this cycle. The front end picks one
  // by its own marker, so no path runs from its outputs through the host back into it.
  logic [NumCells-1:0] late_plain;
  logic [NumCells-1:0] late_marker;

  // cell abort, held high by the host until the cell has drained
  logic [NumCells-1:0] cell_abort;

  // antenna-0 subframe markers and the per-cell count
  logic [NumCells-1:0] marker;
  subframe_t [NumCells-1:0] subframe;

  modport host(
      output arm_valid,
      output arm_slot,
      output arm_cfg,
      output late_plain,
      output late_marker,
      output cell_abort,
      input arm_ready,
      input marker,
      input subframe
  );

  modport fe(
      input arm_valid,
      input arm_slot,
      input arm_cfg,
      input late_plain,
      input late_marker,
      input cell_abort,
      output arm_ready,
      output marker,
      output subframe
  );

  modport mon(
      input arm_valid,
      input arm_slot,
      input arm_cfg,
      input late_plain,
      input late_marker,
      input cell_abort,
      input arm_ready,
      input marker,
      input subframe
  );
endinterface
