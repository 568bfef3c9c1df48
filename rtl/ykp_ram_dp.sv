module ykp_ram_dp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     a_en,
    input  logic [$clog2(Depth)-1:0] a_addr,
    output logic [        Width-1:0] a_data,
    input  logic                     b_en,
    input  logic                     b_we,
    input  logic [$clog2(Depth)-1:0] b_addr,
    input  logic [        Width-1:0] b_wdata,
    output logic [        Width-1:0] b_data
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic [Width-1:0] a_array_q;
  logic [Width-1:0] b_array_q;

`ifdef YKP_SRAM_MACROS
  localparam int unsigned SliceW = 32;
  localparam int unsigned Slices = (Width + SliceW - 1) / SliceW;

  if (Depth * Width > 4096) begin : g_macro
    logic [Slices*SliceW-1:0] wide_wdata;
    logic [Slices*SliceW-1:0] wide_a;
    logic [Slices*SliceW-1:0] wide_b;

    assign wide_wdata = {{(Slices * SliceW - Width) {1'b0}}, b_wdata};
    assign a_array_q  = wide_a[Width-1:0];
    assign b_array_q  = wide_b[Width-1:0];

    for (genvar s = 0; s < Slices; s++) begin : g_slice
      if (Depth == 64) begin : g_64
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk),
            .A_MEN (a_en),
            .A_WEN (1'b0),
            .A_REN (a_en),
            .A_ADDR(a_addr),
            .A_DIN ('0),
            .A_DLY (1'b1),
            .A_DOUT(wide_a[s*SliceW+:SliceW]),
            .B_CLK (clk),
            .B_MEN (b_en),
            .B_WEN (b_en && b_we),
            .B_REN (b_en && !b_we),
            .B_ADDR(b_addr),
            .B_DIN (wide_wdata[s*SliceW+:SliceW]),
            .B_DLY (1'b1),
            .B_DOUT(wide_b[s*SliceW+:SliceW])
        );
      end else begin : g_no_macro
        $error("ykp_ram_dp: no dual-port macro of depth %0d", Depth);
      end
    end
  end else begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (b_en && b_we) mem[b_addr] <= b_wdata;
      if (a_en) a_array_q <= mem[a_addr];
      if (b_en && !b_we) b_array_q <= mem[b_addr];
    end
  end
`else
  // a read of the address that port b writes in the same cycle returns the old word
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (b_en && b_we) mem[b_addr] <= b_wdata;
    if (a_en) a_array_q <= mem[a_addr];
    if (b_en && !b_we) b_array_q <= mem[b_addr];
  end
`endif

  // macro outputs are slow, so they are always registered here
  always_ff @(posedge clk) begin
    a_data <= a_array_q;
    b_data <= b_array_q;
  end

  logic unused_addr;
  assign unused_addr = ^{a_addr[AddrW-1:0], b_addr[AddrW-1:0]};

endmodule
