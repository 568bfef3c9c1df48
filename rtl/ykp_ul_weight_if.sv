interface ykp_ul_weight_if;
  import ykp_ul_pkg::*;

  // weights of one group, layers by antennas, with the group's exponent
  logic valid;
  logic ready;
  weight_t [MaxLayers-1:0][NumAntennas-1:0] weight;
  logic signed [WeightExpW-1:0] exponent;
  logic first;
  logic last;
  cell_t cell_id;

  modport mmse(
      output valid,
      input ready,
      output weight,
      output exponent,
      output first,
      output last,
      output cell_id
  );
  modport eq(
      input valid,
      output ready,
      input weight,
      input exponent,
      input first,
      input last,
      input cell_id
  );
endinterface
