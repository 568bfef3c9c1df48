module ykp_fft_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [Width-1:0] wdata,
    input logic pop,
    output logic [Width-1:0] rdata,
    output logic empty,
    output logic full
);

  localparam int unsigned PtrW = $clog2(Depth);

  logic [Width-1:0] entry_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] count_q;

  assign empty = (count_q == '0);
  assign full  = (count_q == (PtrW + 1)'(Depth));
  assign rdata = entry_q[rd_ptr_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) entry_q[wr_ptr_q] <= wdata;
  end

endmodule
