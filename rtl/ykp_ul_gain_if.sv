interface ykp_ul_gain_if;
  import ykp_ul_pkg::*;

  // mean MMSE gain of each layer of one item
  logic valid;
  logic ready;
  logic [MaxLayers-1:0][GainW-1:0] gain;
  cell_t cell_id;

  modport mmse(output valid, input ready, output gain, output cell_id);
  modport wr(input valid, output ready, input gain, input cell_id);
endinterface
