module ykp_det_readout
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // root constants
    input logic short_seq,
    input logic [BoundW-1:0] half_points,
    input logic [WindowCountW-1:0] windows,
    input logic [GuardW-1:0] guard,
    input logic [CountPtsW-1:0] noise_count,
    input logic [ThreshProdW-1:0] thresh_a_sum,
    input logic [LimitW-1:0] b_level,
    input logic [FactorW-1:0] tolerance,
    input logic sidelobe_off,
    input strong_t [1:0] strongest,
    input pdp_t [1:0] last_point,

    // window tables of the two lanes
    input logic table_rd_en,
    input logic [WindowCountW-1:0] read_index,
    output logic [WindowW-1:0] table_rd_addr,
    input window_t [1:0] table_rd_data,
    input logic [1:0][MaxWindows-1:0] table_valid,

    output logic out_valid,
    output logic out_detect,
    output logic [WindowW-1:0] out_index,
    output pdp_t out_peak,
    output logic [TaW-1:0] out_advance
);

  // window table read-out: entry windows-1 first, then 0..windows-1
  logic [PdpRdLat-1:0] tr_valid_q;
  logic [PdpRdLat-1:0][WindowCountW-1:0] tr_order_q;
  logic [PdpRdLat-1:0][WindowW-1:0] tr_addr_q;

  assign table_rd_addr = (read_index == '0) ? WindowW'(windows - 1'b1) : WindowW'(read_index - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) tr_valid_q <= '0;
    else tr_valid_q <= {tr_valid_q[PdpRdLat-2:0], table_rd_en};
  end

  always_ff @(posedge clk) begin
    tr_order_q <= {tr_order_q[PdpRdLat-2:0], read_index};
    tr_addr_q  <= {tr_addr_q[PdpRdLat-2:0], table_rd_addr};
  end

  // merge the two lanes; a window across M/2 has a part in each
  window_t merged;
  logic take_high;
  logic [WindowW-1:0] merge_addr;

  assign merge_addr = tr_addr_q[PdpRdLat-1];
  assign take_high = table_valid[1][merge_addr] &&
      (!table_valid[0][merge_addr] || table_rd_data[1].peak > table_rd_data[0].peak);

  always_comb begin
    merged = take_high ? table_rd_data[1] : table_rd_data[0];
    if (merged.position == '0) merged.left = last_point[1];
    else if ({1'b0, merged.position} == half_points) merged.left = last_point[0];
  end

  window_t merged_q;
  logic merged_valid_q;
  logic [WindowCountW-1:0] merged_order_q;

  always_ff @(posedge clk) begin
    if (!rst_n) merged_valid_q <= 1'b0;
    else merged_valid_q <= tr_valid_q[PdpRdLat-1];
  end

  always_ff @(posedge clk) begin
    merged_q <= merged;
    merged_order_q <= tr_order_q[PdpRdLat-1];
  end

  // each window is evaluated with the windows on either side
  pdp_t low_peak_q;
  logic [PointW-1:0] low_position_q;
  window_t cur_q;
  pdp_t first_peak_q;
  logic [PointW-1:0] first_position_q;
  logic tail_eval_q;
  logic ev_valid_q;
  logic [WindowW-1:0] ev_index_q;
  window_t ev_window_q;
  pdp_t ev_low_peak_q;
  logic [PointW-1:0] ev_low_position_q;
  pdp_t ev_high_peak_q;
  logic [PointW-1:0] ev_high_position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_eval_q <= 1'b0;
      ev_valid_q  <= 1'b0;
    end else begin
      tail_eval_q <= merged_valid_q && (merged_order_q == windows);
      ev_valid_q  <= (merged_valid_q && merged_order_q >= WindowCountW'(2)) || tail_eval_q;
    end
  end

  always_ff @(posedge clk) begin
    if (merged_valid_q) begin
      if (merged_order_q == '0) begin
        low_peak_q <= merged_q.peak;
        low_position_q <= merged_q.position;
      end else if (merged_order_q == WindowCountW'(1)) begin
        cur_q <= merged_q;
        first_peak_q <= merged_q.peak;
        first_position_q <= merged_q.position;
      end else begin
        low_peak_q <= cur_q.peak;
        low_position_q <= cur_q.position;
        cur_q <= merged_q;
      end
    end
    if (tail_eval_q) begin
      ev_index_q <= WindowW'(windows - 1'b1);
      ev_window_q <= cur_q;
      ev_low_peak_q <= low_peak_q;
      ev_low_position_q <= low_position_q;
      ev_high_peak_q <= first_peak_q;
      ev_high_position_q <= first_position_q;
    end else begin
      ev_index_q <= WindowW'(merged_order_q - WindowCountW'(2));
      ev_window_q <= cur_q;
      ev_low_peak_q <= low_peak_q;
      ev_low_position_q <= low_position_q;
      ev_high_peak_q <= merged_q.peak;
      ev_high_position_q <= merged_q.position;
    end
  end


  ykp_det_eval u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .short_seq(short_seq),
      .noise_count(noise_count),
      .thresh_a_sum(thresh_a_sum),
      .thresh_b_level(b_level),
      .tolerance(tolerance),
      .sidelobe_off(sidelobe_off),
      .guard(guard),
      .windows(windows),
      .strongest(strongest),
      .in_valid(ev_valid_q),
      .in_index(ev_index_q),
      .in_window(ev_window_q),
      .in_low_peak(ev_low_peak_q),
      .in_low_position(ev_low_position_q),
      .in_high_peak(ev_high_peak_q),
      .in_high_position(ev_high_position_q),
      .out_valid(out_valid),
      .out_detect(out_detect),
      .out_index(out_index),
      .out_peak(out_peak),
      .out_advance(out_advance)
  );

endmodule
