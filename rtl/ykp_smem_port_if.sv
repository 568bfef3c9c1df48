interface ykp_smem_port_if;
  import ykp_pkg::*;

  // one access per clock, read data two cycles after en
  logic en;
  logic we;
  cell_t cell_id;
  half_t half;
  logic bank;
  logic [BankAddrW-1:0] addr;
  logic [WordW-1:0] wdata;
  logic [WordW-1:0] rdata;

  modport master(
      output en,
      output we,
      output cell_id,
      output half,
      output bank,
      output addr,
      output wdata,
      input rdata
  );
  modport slave(
      input en,
      input we,
      input cell_id,
      input half,
      input bank,
      input addr,
      input wdata,
      output rdata
  );
endinterface
