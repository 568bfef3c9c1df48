module ykp_ram_2p #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 32
) (
    input logic clk,
    input logic wr_en,
    input logic [$clog2(Depth)-1:0] wr_addr,
    input logic [Width-1:0] wr_data,
    input logic rd_en,
    input logic [$clog2(Depth)-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic [Width-1:0] array_q;

`ifdef YKP_SRAM_MACROS
  localparam int unsigned SliceW = 32;
  localparam int unsigned Slices = (Width + SliceW - 1) / SliceW;

  if (Depth * Width > 4096) begin : g_macro
    logic [Slices*SliceW-1:0] wide_wdata;
    logic [Slices*SliceW-1:0] wide_q;

    assign wide_wdata = {{(Slices * SliceW - Width) {1'b0}}, wr_data};
    assign array_q = wide_q[Width-1:0];

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      if (Depth == 1024) begin : g_1024
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK(clk),
            .A_MEN(rd_en),
            .A_WEN(1'b0),
            .A_REN(rd_en),
            .A_ADDR(rd_addr),
            .A_DIN('0),
            .A_DLY(1'b1),
            .A_DOUT(wide_q[s*SliceW+:SliceW]),
            .A_BM('0),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0),
            .B_CLK(clk),
            .B_MEN(wr_en),
            .B_WEN(wr_en),
            .B_REN(1'b0),
            .B_ADDR(wr_addr),
            .B_DIN(wide_wdata[s*SliceW+:SliceW]),
            .B_DLY(1'b1),
            .B_DOUT(),
            .B_BM({SliceW{1'b1}}),
            .B_BIST_CLK(1'b0),
            .B_BIST_EN(1'b0),
            .B_BIST_MEN(1'b0),
            .B_BIST_WEN(1'b0),
            .B_BIST_REN(1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN('0),
            .B_BIST_BM('0)
        );
      end else if (Depth == 512) begin : g_512
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
            .A_CLK(clk),
            .A_MEN(rd_en),
            .A_WEN(1'b0),
            .A_REN(rd_en),
            .A_ADDR(rd_addr),
            .A_DIN('0),
            .A_DLY(1'b1),
            .A_DOUT(wide_q[s*SliceW+:SliceW]),
            .A_BM('0),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0),
            .B_CLK(clk),
            .B_MEN(wr_en),
            .B_WEN(wr_en),
            .B_REN(1'b0),
            .B_ADDR(wr_addr),
            .B_DIN(wide_wdata[s*SliceW+:SliceW]),
            .B_DLY(1'b1),
            .B_DOUT(),
            .B_BM({SliceW{1'b1}}),
            .B_BIST_CLK(1'b0),
            .B_BIST_EN(1'b0),
            .B_BIST_MEN(1'b0),
            .B_BIST_WEN(1'b0),
            .B_BIST_REN(1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN('0),
            .B_BIST_BM('0)
        );
      end else if (Depth == 256) begin : g_256
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK(clk),
            .A_MEN(rd_en),
            .A_WEN(1'b0),
            .A_REN(rd_en),
            .A_ADDR(rd_addr),
            .A_DIN('0),
            .A_DLY(1'b1),
            .A_DOUT(wide_q[s*SliceW+:SliceW]),
            .A_BM('0),
            .A_BIST_CLK(1'b0),
            .A_BIST_EN(1'b0),
            .A_BIST_MEN(1'b0),
            .A_BIST_WEN(1'b0),
            .A_BIST_REN(1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN('0),
            .A_BIST_BM('0),
            .B_CLK(clk),
            .B_MEN(wr_en),
            .B_WEN(wr_en),
            .B_REN(1'b0),
            .B_ADDR(wr_addr),
            .B_DIN(wide_wdata[s*SliceW+:SliceW]),
            .B_DLY(1'b1),
            .B_DOUT(),
            .B_BM({SliceW{1'b1}}),
            .B_BIST_CLK(1'b0),
            .B_BIST_EN(1'b0),
            .B_BIST_MEN(1'b0),
            .B_BIST_WEN(1'b0),
            .B_BIST_REN(1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN('0),
            .B_BIST_BM('0)
        );
      end else if (Depth == 64) begin : g_64
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk),
            .A_MEN (rd_en),
            .A_WEN (1'b0),
            .A_REN (rd_en),
            .A_ADDR(rd_addr),
            .A_DIN ('0),
            .A_DLY (1'b1),
            .A_DOUT(wide_q[s*SliceW+:SliceW]),
            .B_CLK (clk),
            .B_MEN (wr_en),
            .B_WEN (wr_en),
            .B_REN (1'b0),
            .B_ADDR(wr_addr),
            .B_DIN (wide_wdata[s*SliceW+:SliceW]),
            .B_DLY (1'b1),
            .B_DOUT()
        );
      end else begin : g_no_macro
        $error("ykp_ram_2p: no two-port macro of depth %0d", Depth);
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) array_q <= mem[rd_addr];
    end
  end
`else
  // read and write of one address in one cycle return the old word
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) array_q <= mem[rd_addr];
  end
`endif

  // macro output is slow, so it is always registered here
  always_ff @(posedge clk) rd_data <= array_q;

  logic unused_addr;
  assign unused_addr = ^{wr_addr[AddrW-1:0], rd_addr[AddrW-1:0]};

endmodule
