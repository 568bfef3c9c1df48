interface ykp_ul_chan_if;
  import ykp_ul_pkg::*;

  // slope-free channel of one group, antennas by layers, and the item's noise variance, both scaled
  // by the item's power of two
  logic valid;
  logic ready;
  chan_t [NumAntennas-1:0][MaxLayers-1:0] chan;
  logic [SigmaW-1:0] sigma;
  logic signed [ScaleW-1:0] scale;
  logic first;
  logic last;
  cell_t cell_id;

  modport chest(
      output valid,
      input ready,
      output chan,
      output sigma,
      output scale,
      output first,
      output last,
      output cell_id
  );
  modport mmse(
      input valid,
      output ready,
      input chan,
      input sigma,
      input scale,
      input first,
      input last,
      input cell_id
  );
endinterface
