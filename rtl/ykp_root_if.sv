interface ykp_root_if;
  import ykp_pkg::*;

  // next root, taken while the current one streams
  logic prep_valid;
  logic prep_ready;
  root_t prep_root;
  logic prep_short;

  // start streaming the prepared root; bins follow RootGenLat cycles later
  logic start;
  logic bin_valid;
  cplx_t [1:0] bin;

  modport corr(
      output prep_valid,
      output prep_root,
      output prep_short,
      input prep_ready,
      output start,
      input bin_valid,
      input bin
  );
  modport gen(
      input prep_valid,
      input prep_root,
      input prep_short,
      output prep_ready,
      input start,
      output bin_valid,
      output bin
  );
endinterface
