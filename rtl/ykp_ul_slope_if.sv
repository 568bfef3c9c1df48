interface ykp_ul_slope_if;
  import ykp_ul_pkg::*;

  // per-layer phase to put back: start at the allocation's first subcarrier, step per subcarrier
  logic valid;
  logic ready;
  logic signed [MaxLayers-1:0][AngleW-1:0] start;
  logic signed [MaxLayers-1:0][AngleW-1:0] step;
  cell_t cell_id;

  modport chest(output valid, input ready, output start, output step, output cell_id);
  modport eq(input valid, output ready, input start, input step, input cell_id);
endinterface
