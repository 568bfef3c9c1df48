package ykp_det_pkg;
  import ykp_pkg::*;

  // window table
  localparam int unsigned MaxWindows = 64;
  localparam int unsigned WindowW = 6;
  localparam int unsigned WindowCountW = 7;

  // window boundaries: X * M / NZC by the constant round(2^16 * M / NZC)
  localparam int unsigned ScaleLong = 79987;
  localparam int unsigned ScaleShort = 120699;
  localparam int unsigned ScaledW = 27;
  localparam int unsigned SixteenthW = 15;
  localparam int unsigned BoundW = PointW + 1;

  // sidelobe envelope, unsigned 0.20
  localparam int unsigned EnvelopeW = 20;
  localparam int unsigned EnvelopeFracW = 20;

  // evaluation
  localparam int unsigned CorrW = 5;
  localparam int unsigned CountPtsW = PointW + 1;
  localparam int unsigned ThreshProdW = FactorW + PdpSumW;
  localparam int unsigned LimitW = PdpW + 1;

  typedef logic [SixteenthW-1:0] sixteenth_t;

  // one window peak with its neighbours
  typedef struct packed {
    pdp_t peak;
    logic [PointW-1:0] position;
    sixteenth_t start;
    pdp_t left;
    pdp_t right;
  } window_t;

  localparam int unsigned WindowEntryW = $bits(window_t);

  // one of the root's two strongest window peaks
  typedef struct packed {
    logic valid;
    pdp_t peak;
    logic [WindowW-1:0] index;
  } rank_t;

  typedef struct packed {
    rank_t rank;
    logic [PointW-1:0] position;
  } strong_t;

  // a larger peak is stronger, and of equal peaks the one of the lower window
  function automatic logic stronger(input rank_t a, input rank_t b);
    return a.valid && (!b.valid || a.peak > b.peak || (a.peak == b.peak && a.index < b.index));
  endfunction

endpackage
