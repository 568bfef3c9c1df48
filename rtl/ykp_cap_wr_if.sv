interface ykp_cap_wr_if;
  import ykp_pkg::*;

  // capture writes, one port per cell and bank
  logic [NumCells-1:0][NumBanks-1:0] we;
  half_t [NumCells-1:0] half;
  logic [NumCells-1:0][NumBanks-1:0][BankAddrW-1:0] addr;
  logic [NumCells-1:0][NumBanks-1:0][WordW-1:0] data;

  modport fe(output we, output half, output addr, output data);
  modport smem(input we, input half, input addr, input data);
endinterface
