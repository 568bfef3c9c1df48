module ykp_ram_1p #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 64
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(Depth)-1:0] addr,
    input logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic [Width-1:0] array_q;

`ifdef YKP_SRAM_MACROS
  if (Depth == 1024 && Width == 64) begin : g_macro
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK(clk),
        .A_MEN(en),
        .A_WEN(en & we),
        .A_REN(en & ~we),
        .A_ADDR(addr),
        .A_DIN(wdata),
        .A_DLY(1'b1),
        .A_DOUT(array_q),
        .A_BM({Width{1'b1}}),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];
    always_ff @(posedge clk) begin
      if (en && we) mem[addr] <= wdata;
      if (en && !we) array_q <= mem[addr];
    end
  end
`else
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (en && we) mem[addr] <= wdata;
    if (en && !we) array_q <= mem[addr];
  end
`endif

  // macro output is slow, so it is always registered here
  always_ff @(posedge clk) rdata <= array_q;

  logic unused_addr;
  assign unused_addr = ^addr[AddrW-1:0];

endmodule
