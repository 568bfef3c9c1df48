module ykp_det_eval
  import ykp_pkg::*;
  import ykp_det_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // root constants
    input logic short_seq,
    input logic [CountPtsW-1:0] noise_count,
    input logic [ThreshProdW-1:0] thresh_a_sum,
    input logic [LimitW-1:0] thresh_b_level,
    input logic [FactorW-1:0] sidelobe,
    input sixteenth_t ncs_length,

    // one window and the peaks of its two neighbours
    input logic in_valid,
    input logic [WindowW-1:0] in_index,
    input window_t in_window,
    input pdp_t in_low_peak,
    input logic [PointW-1:0] in_low_position,
    input pdp_t in_high_peak,
    input logic [PointW-1:0] in_high_position,

    output logic out_valid,
    output logic out_detect,
    output logic [WindowW-1:0] out_index,
    output pdp_t out_peak,
    output logic [TaW-1:0] out_advance
);

  localparam int unsigned Lat = 12;
  localparam int unsigned DetectLat = 6;
  localparam int unsigned SideW = FactorW + PdpW;
  localparam int unsigned DistW = PointW + 1;
  localparam int unsigned AdvW = TaW + 2;
  localparam sixteenth_t GuardStart = SixteenthW'(16 * GuardPoints);

  // delay line of the window fields
  logic [Lat-1:0] valid_q;
  logic [Lat-1:0][WindowW-1:0] index_q;
  pdp_t [Lat-1:0] peak_q;
  sixteenth_t [Lat-1:0] start_q;
  logic [Lat-1:0][PointW-1:0] position_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[Lat-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    index_q <= {index_q[Lat-2:0], in_index};
    peak_q <= {peak_q[Lat-2:0], in_window.peak};
    start_q <= {start_q[Lat-2:0], in_window.start + GuardStart};
    position_late_q <= {position_late_q[Lat-2:0], in_window.position};
  end

  // threshold products
  logic [CountPtsW+PdpW-1:0] count_product;
  logic [SideW-1:0] sidelobe_product;

  ykp_det_mult #(
      .AW(CountPtsW),
      .BW(PdpW)
  ) u_count_mult (
      .clk(clk),
      .a(noise_count),
      .b(in_window.peak),
      .product(count_product)
  );

  ykp_det_mult #(
      .AW(FactorW),
      .BW(PdpW)
  ) u_sidelobe_mult (
      .clk(clk),
      .a(sidelobe),
      .b(in_window.peak),
      .product(sidelobe_product)
  );

  // neighbour strength and cyclic distance
  logic [1:0] stronger_s1;
  logic [1:0][DistW-1:0] gap_s1;
  pdp_t [1:0] neighbour_s1;
  logic above_b_s1;
  logic [DistW-1:0] point_count;

  assign point_count = short_seq ? DistW'(FftShort) : DistW'(FftLong);

  function automatic logic [DistW-1:0] gap(input logic [PointW-1:0] a, input logic [PointW-1:0] b);
    return (a >= b) ? DistW'(a - b) : DistW'(b - a);
  endfunction

  always_ff @(posedge clk) begin
    stronger_s1[0] <= (in_low_peak > in_window.peak);
    stronger_s1[1] <= (in_high_peak > in_window.peak);
    gap_s1[0] <= gap(in_window.position, in_low_position);
    gap_s1[1] <= gap(in_window.position, in_high_position);
    neighbour_s1[0] <= in_low_peak;
    neighbour_s1[1] <= in_high_peak;
    above_b_s1 <= ({1'b0, in_window.peak} >= thresh_b_level);
  end

  logic [1:0] stronger_s2;
  logic [1:0] near_s2;
  pdp_t [1:0] neighbour_s2;
  logic above_b_s2;

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic [DistW-1:0] wrapped;
    logic [DistW-1:0] distance;
    assign wrapped  = point_count - gap_s1[side];
    assign distance = (gap_s1[side] < wrapped) ? gap_s1[side] : wrapped;
    always_ff @(posedge clk) begin
      stronger_s2[side] <= stronger_s1[side];
      near_s2[side] <= ({distance, 4'b0000} <= (DistW + 4)'(ncs_length));
      neighbour_s2[side] <= neighbour_s1[side];
    end
  end

  always_ff @(posedge clk) above_b_s2 <= above_b_s1;

  logic [1:0] side_hit_s3;
  pdp_t [1:0] neighbour_s3;
  logic above_b_s3;

  always_ff @(posedge clk) begin
    side_hit_s3  <= stronger_s2 & near_s2;
    neighbour_s3 <= neighbour_s2;
    above_b_s3   <= above_b_s2;
  end

  logic [1:0] side_hit_s4;
  pdp_t [1:0] neighbour_s4;
  logic above_b_s4;

  always_ff @(posedge clk) begin
    side_hit_s4  <= side_hit_s3;
    neighbour_s4 <= neighbour_s3;
    above_b_s4   <= above_b_s3;
  end

  // products are valid in the fourth cycle after the window
  logic above_a_s5;
  logic [1:0] sidelobe_s5;
  logic above_b_s5;
  logic [ThreshProdW:0] scaled_peak;

  assign scaled_peak = (ThreshProdW + 1)'({count_product, 8'h00});

  always_ff @(posedge clk) begin
    above_a_s5 <= (scaled_peak >= {1'b0, thresh_a_sum});
    for (int side = 0; side < 2; side++) begin
      sidelobe_s5[side] <= side_hit_s4[side] &&
          (SideW'({neighbour_s4[side], 8'h00}) > sidelobe_product);
    end
    above_b_s5 <= above_b_s4;
  end

  logic detect_s6;
  logic [Lat-DetectLat-2:0] detect_q;

  always_ff @(posedge clk) begin
    detect_s6 <= above_a_s5 && above_b_s5 && (sidelobe_s5 == 2'b00);
    detect_q  <= {detect_q[Lat-DetectLat-3:0], detect_s6};
  end

  // timing advance from the window start less the guard, refined by the interpolation
  logic signed [CorrW-1:0] correction;
  logic signed [ AdvW-1:0] advance;

  ykp_det_interp u_interp (
      .clk(clk),
      .peak(in_window.peak),
      .left(in_window.left),
      .right(in_window.right),
      .correction(correction)
  );

  assign advance = $signed(
      AdvW'({position_late_q[Lat-2], 4'b0000})
  ) - $signed(
      AdvW'(start_q[Lat-2])
  ) + AdvW'(correction);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[Lat-2];
    end
  end

  always_ff @(posedge clk) begin
    out_detect <= detect_q[Lat-DetectLat-2];
    out_index <= index_q[Lat-2];
    out_peak <= peak_q[Lat-2];
    out_advance <= advance[AdvW-1] ? '0 : advance[TaW-1:0];
  end

endmodule
