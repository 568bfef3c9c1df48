interface ykp_ul_beat_if;
  import ykp_ul_pkg::*;

  // grid beats in read order: one subcarrier of four antennas per beat
  logic valid;
  logic ready;
  sample_t [NumAntennas-1:0] data;
  logic [1:0] pass;
  logic last;
  cell_t cell_id;

  modport src(output valid, input ready, output data, output pass, output last, output cell_id);
  modport dst(input valid, output ready, input data, input pass, input last, input cell_id);
  modport mon(input valid, input ready, input data, input pass, input last, input cell_id);
endinterface
