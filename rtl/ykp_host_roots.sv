module ykp_host_roots
  import ykp_pkg::*;
#(
    parameter int unsigned RootsPerBeat = AxiDataW / 16,
    parameter int unsigned RowW = $clog2(MaxRoots / RootsPerBeat)
) (
    input logic clk,

    input logic                     we,
    input slot_t                    wr_slot,
    input logic  [        RowW-1:0] wr_row,
    input root_t [RootsPerBeat-1:0] wr_data,

    input  slot_t     rd_slot,
    input  root_pos_t rd_pos,
    output root_t     rd_data
);

  localparam int unsigned ColW = $clog2(RootsPerBeat);

  root_t roots_q[NumSlots][MaxRoots];
  root_t rd_data_q;

  always_ff @(posedge clk) begin
    if (we) begin
      for (int j = 0; j < RootsPerBeat; j++) begin
        roots_q[wr_slot][{wr_row, ColW'(j)}] <= wr_data[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_data_q <= roots_q[rd_slot][rd_pos];
  end

  assign rd_data = rd_data_q;

endmodule
