interface ykp_pdp_rd_if;
  import ykp_pkg::*;

  // word w holds points w (low) and w + M/2 (high); data PdpRdLat cycles after en
  logic en;
  cell_t cell_id;
  logic buffer;
  logic [WordAddrW-1:0] addr;
  pdp_t [1:0] rdata;

  modport det(output en, output cell_id, output buffer, output addr, input rdata);
  modport pdp(input en, input cell_id, input buffer, input addr, output rdata);
endinterface
