// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_apb_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  import ykp_tb_pkg::*;

  logic reset_clocked;
  initial reset_clocked = 1'b0;
  always @(posedge clk) reset_clocked <= !rst_n;

  localparam int unsigned WaitLimit = 16;

  bit busy;
  int unsigned accesses;
  logic [2:0] prot_next;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    busy = 0;
    accesses = 0;
    prot_next = '0;
  end

  // Signals change on the falling edge, so that no blocking or nonblocking write of the bench
  // races the sampling edge in either simulator.
  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] wdata,
                         input logic [3:0] strobes, output logic [31:0] rdata, output logic error);
    int unsigned waits = 0;
    while (busy) @(posedge clk);
    busy = 1;
    if (clk) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? wdata : 32'h0;
    pstrb = write ? strobes : 4'h0;
    pprot = prot_next;
    prot_next = prot_next + 3'd3;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready || !rst_n || waits >= WaitLimit) break;
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    if (!rst_n) begin
      error = 1'bx;
    end else if (!pready) begin
      check_fail($sformatf(
                 "APB access to 0x%03h: no pready after %0d wait states", address, WaitLimit));
    end else if (waits != 0) begin
      check_fail($sformatf("APB access to 0x%03h: %0d wait states", address, waits));
    end
    accesses++;
    busy = 0;
  endtask

  // back to idle unless the next access has begun
  always @(negedge clk) begin
    if (!busy && psel) begin
      psel = 1'b0;
      penable = 1'b0;
    end
  end

  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       input logic [3:0] strobes = 4'hF, output logic error);
    logic [31:0] unused;
    access (1'b1, address, data, strobes, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output logic error);
    access (1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  // no wait states
  a_pready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> pready)
  else check_fail("APB: pready low out of reset");

  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |-> !pready)
  else check_fail("APB: pready high in reset");

endmodule
