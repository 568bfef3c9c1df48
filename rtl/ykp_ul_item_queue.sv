module ykp_ul_item_queue
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Width = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NumCells-1:0] abort,
    input logic push,
    input cell_t push_cell,
    input logic [Width-1:0] push_data,
    output logic push_ready,
    input logic pop,
    output logic head_valid,
    output cell_t head_cell,
    output logic [Width-1:0] head_data,
    output logic [NumCells-1:0] busy
);

  // two entries, entry 0 is the head; an entry of an aborted cell leaves at once
  logic [1:0] valid_q;
  cell_t [1:0] cell_q;
  logic [1:0][Width-1:0] data_q;

  logic keep_head;
  logic keep_tail;
  logic take;

  assign push_ready = rst_n && !valid_q[1];
  assign head_valid = valid_q[0] && !abort[cell_q[0]];
  assign head_cell = cell_q[0];
  assign head_data = data_q[0];

  assign keep_head = valid_q[0] && !abort[cell_q[0]] && !pop;
  assign keep_tail = valid_q[1] && !abort[cell_q[1]];
  assign take = push && push_ready && !abort[push_cell];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= keep_head || keep_tail || take;
      valid_q[1] <= (keep_head && keep_tail) || ((keep_head || keep_tail) && take);
    end
  end

  // compaction
  always_ff @(posedge clk) begin
    if (keep_head) begin
      if (keep_tail) begin
        cell_q[1] <= cell_q[1];
        data_q[1] <= data_q[1];
      end else begin
        cell_q[1] <= push_cell;
        data_q[1] <= push_data;
      end
    end else if (keep_tail) begin
      cell_q[0] <= cell_q[1];
      data_q[0] <= data_q[1];
      cell_q[1] <= push_cell;
      data_q[1] <= push_data;
    end else begin
      cell_q[0] <= push_cell;
      data_q[0] <= push_data;
    end
  end

  always_comb begin
    busy = '0;
    for (int c = 0; c < NumCells; c++) begin
      busy[c] = (valid_q[0] && cell_q[0] == cell_t'(c)) || (valid_q[1] && cell_q[1] == cell_t'(c));
    end
  end

endmodule
