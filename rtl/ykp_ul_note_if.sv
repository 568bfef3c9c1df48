interface ykp_ul_note_if;
  import ykp_ul_pkg::*;

  // records that do not pass through the pipeline, in the cell's item order
  logic  valid;
  logic  ready;
  note_t note;

  modport sched(output valid, input ready, output note);
  modport wr(input valid, output ready, input note);
  modport mon(input valid, input ready, input note);
endinterface
