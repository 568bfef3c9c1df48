module ykp_det_lane
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // boundary generator set-up for one root
    input logic init,
    input logic init_window,
    input logic [BoundW-1:0] init_bound,
    input logic [ScaledW-1:0] init_scaled,
    input logic [WindowCountW-1:0] windows,
    input logic [ScaledW-1:0] ncs_scaled,
    input logic seek_step,
    output logic [BoundW-1:0] bound,

    // one point with its neighbours per cycle
    input logic point_valid,
    input logic [PointW-1:0] point_index,
    input pdp_t point_prev,
    input pdp_t point_value,
    input pdp_t point_next,
    input logic flush,

    // window table
    input logic table_rd_en,
    input logic [WindowW-1:0] table_rd_addr,
    output window_t table_rd_data,
    output logic [MaxWindows-1:0] table_valid,

    // the two strongest window peaks written
    output strong_t [1:0] strongest
);

  localparam logic [BoundW-1:0] NoBound = '1;

  // current region, the next one and the scaled end of the next one
  logic cur_window_q;
  logic [WindowW-1:0] cur_index_q;
  sixteenth_t cur_start_q;
  logic next_window_q;
  logic [WindowW-1:0] next_index_q;
  sixteenth_t next_start_q;
  logic [ScaledW-1:0] scaled_q;
  logic [WindowCountW-1:0] windows_q;
  logic [ScaledW-1:0] ncs_scaled_q;

  logic advance;
  logic crossing;
  sixteenth_t scaled_start;
  logic [BoundW-1:0] scaled_bound;

  // start in 1/16 point rounded half up, first point at or after it
  assign scaled_start = SixteenthW'((scaled_q + ScaledW'(2048)) >> 12);
  assign scaled_bound = BoundW'((scaled_start + SixteenthW'(15)) >> 4);

  assign crossing = point_valid && ({1'b0, point_index} == bound);
  assign advance = seek_step || crossing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_window_q <= 1'b0;
      cur_index_q <= '0;
      next_window_q <= 1'b0;
      next_index_q <= '0;
      bound <= NoBound;
      windows_q <= '0;
    end else if (init) begin
      cur_window_q <= init_window;
      cur_index_q <= '0;
      next_window_q <= 1'b0;
      next_index_q <= '0;
      bound <= init_bound;
      windows_q <= windows;
    end else if (advance) begin
      cur_window_q <= next_window_q;
      cur_index_q  <= next_index_q;
      if (!next_window_q && windows_q >= WindowCountW'(2)) begin
        bound <= scaled_bound;
        next_window_q <= 1'b1;
        next_index_q <= WindowW'(windows_q - 1'b1);
      end else if (next_window_q && next_index_q >= WindowW'(2)) begin
        bound <= scaled_bound;
        next_index_q <= next_index_q - 1'b1;
      end else begin
        bound <= NoBound;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      cur_start_q <= '0;
      scaled_q <= init_scaled;
      ncs_scaled_q <= ncs_scaled;
    end else if (advance) begin
      cur_start_q <= next_start_q;
      next_start_q <= scaled_start;
      scaled_q <= scaled_q + ncs_scaled_q;
    end
  end

  // running peak of the current window
  window_t peak_q;
  logic peak_valid_q;
  window_t candidate;
  logic table_write;
  logic [MaxWindows-1:0] table_valid_q;

  assign candidate.peak = point_value;
  assign candidate.position = point_index;
  assign candidate.start = crossing ? next_start_q : cur_start_q;
  assign candidate.left = point_prev;
  assign candidate.right = point_next;

  assign table_write = (crossing || flush) && cur_window_q && peak_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid_q <= 1'b0;
    end else if (init || flush) begin
      peak_valid_q <= 1'b0;
    end else if (crossing) begin
      peak_valid_q <= next_window_q;
    end else if (point_valid && cur_window_q && (!peak_valid_q || point_value > peak_q.peak)) begin
      peak_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (crossing || (point_valid && (!peak_valid_q || point_value > peak_q.peak))) begin
      peak_q <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) table_valid_q <= '0;
    else if (init) table_valid_q <= '0;
    else if (table_write) table_valid_q[cur_index_q] <= 1'b1;
  end

  assign table_valid = table_valid_q;

  // strongest window peaks of the lane
  strong_t written;

  assign written = '{
          rank: '{valid: 1'b1, peak: peak_q.peak, index: cur_index_q},
          position: peak_q.position
      };

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      strongest <= '0;
    end else if (table_write) begin
      if (stronger(written.rank, strongest[0].rank)) begin
        strongest[0] <= written;
        strongest[1] <= strongest[0];
      end else if (stronger(written.rank, strongest[1].rank)) begin
        strongest[1] <= written;
      end
    end
  end

  ykp_ram_2p #(
      .Depth(MaxWindows),
      .Width(WindowEntryW)
  ) u_table (
      .clk(clk),
      .wr_en(table_write),
      .wr_addr(cur_index_q),
      .wr_data(peak_q),
      .rd_en(table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data)
  );

endmodule
