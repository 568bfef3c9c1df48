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
    input logic [FactorW-1:0] tolerance,
    input logic sidelobe_off,
    input logic [GuardW-1:0] guard,
    input logic [WindowCountW-1:0] windows,
    input strong_t [1:0] strongest,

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

  localparam int unsigned Lat = 14;
  localparam int unsigned DetectLat = 10;
  localparam int unsigned SideW = FactorW + PdpW;
  localparam int unsigned DistW = PointW + 1;
  localparam int unsigned AdvW = TaW + 2;
  localparam int unsigned EnvelopeProdW = EnvelopeW + PdpW;
  localparam int unsigned ToleranceFracW = 12;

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
    start_q <= {start_q[Lat-2:0], in_window.start + SixteenthW'({guard, 4'b0000})};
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
      .BW(PdpW),
      .PieceW(4)
  ) u_sidelobe_mult (
      .clk(clk),
      .a(tolerance),
      .b(in_window.peak),
      .product(sidelobe_product)
  );

  // the windows each peak is tested against: the two neighbours and the strongest other window
  localparam int unsigned Sides = 3;

  rank_t own;
  strong_t [Sides-1:0] other;
  logic [WindowW-1:0] last_index;

  assign last_index = WindowW'(windows - 1'b1);
  assign own = '{valid: 1'b1, peak: in_window.peak, index: in_index};
  assign other[0] = '{
          rank: '{
              valid: 1'b1,
              peak: in_low_peak,
              index: (in_index == '0) ? last_index : in_index - 1'b1
          },
          position: in_low_position
      };
  assign other[1] = '{
          rank: '{
              valid: 1'b1,
              peak: in_high_peak,
              index: (in_index == last_index) ? '0 : in_index + 1'b1
          },
          position: in_high_position
      };
  assign other[2] = (strongest[0].rank.index == in_index) ? strongest[1] : strongest[0];

  // strength and cyclic distance
  logic [Sides-1:0] stronger_s1;
  logic [Sides-1:0][DistW-1:0] gap_s1;
  pdp_t [Sides-1:0] neighbour_s1;
  logic above_b_s1;
  logic [DistW-1:0] point_count;

  assign point_count = short_seq ? DistW'(FftShort) : DistW'(FftLong);

  function automatic logic [DistW-1:0] gap(input logic [PointW-1:0] a, input logic [PointW-1:0] b);
    return (a >= b) ? DistW'(a - b) : DistW'(b - a);
  endfunction

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      stronger_s1[side] <= stronger(other[side].rank, own);
      gap_s1[side] <= gap(in_window.position, other[side].position);
      neighbour_s1[side] <= other[side].rank.peak;
    end
    above_b_s1 <= ({1'b0, in_window.peak} >= thresh_b_level);
  end

  // envelope at the distance of each stronger peak, times that peak
  logic [Sides-1:0][EnvelopeProdW-1:0] envelope_product;
  logic [Sides-1:0] stronger_s7;

  for (genvar side = 0; side < Sides; side++) begin : g_side
    logic [DistW-1:0] wrapped;
    logic [DistW-2:0] distance_s2;
    logic [EnvelopeW-1:0] envelope;
    logic [EnvelopeW-1:0] envelope_s3;
    pdp_t neighbour_s2;
    pdp_t neighbour_s3;
    logic [5:0] stronger_q;

    assign wrapped = point_count - gap_s1[side];

    always_ff @(posedge clk) begin
      distance_s2  <= (DistW - 1)'((gap_s1[side] < wrapped) ? gap_s1[side] : wrapped);
      neighbour_s2 <= neighbour_s1[side];
      envelope_s3  <= envelope;
      neighbour_s3 <= neighbour_s2;
      stronger_q   <= {stronger_q[4:0], stronger_s1[side]};
    end

    assign stronger_s7[side] = stronger_q[5];

    ykp_det_sidelobe_rom u_rom (
        .short_seq(short_seq),
        .distance(distance_s2),
        .value(envelope)
    );

    ykp_det_mult #(
        .AW(EnvelopeW),
        .BW(PdpW),
        .PieceW(4)
    ) u_envelope_mult (
        .clk(clk),
        .a(envelope_s3),
        .b(neighbour_s3),
        .product(envelope_product[side])
    );
  end

  // the own peak times the reciprocal margin, aligned to the envelope products
  logic [SideW-1:0] sidelobe_s5;
  logic [SideW-1:0] sidelobe_s6;
  logic [SideW-1:0] sidelobe_s7;

  always_ff @(posedge clk) begin
    sidelobe_s5 <= sidelobe_product;
    sidelobe_s6 <= sidelobe_s5;
    sidelobe_s7 <= sidelobe_s6;
  end

  // thresholds, with the products four cycles after the window
  logic [ThreshProdW:0] scaled_peak;
  logic above_a_s5;
  logic [3:0] above_a_q;
  logic [7:0] above_b_q;

  assign scaled_peak = (ThreshProdW + 1)'({count_product, 8'h00});

  always_ff @(posedge clk) begin
    above_a_s5 <= (scaled_peak >= {1'b0, thresh_a_sum});
    above_a_q  <= {above_a_q[2:0], above_a_s5};
    above_b_q  <= {above_b_q[6:0], above_b_s1};
  end

  // a neighbour rejects the peak when 2^8 * peak * tolerance < envelope * neighbour, compared
  // in three pieces over two cycles
  localparam int unsigned CompareW = SideW + EnvelopeFracW - ToleranceFracW;
  localparam int unsigned PieceW = CompareW / 3;

  logic [CompareW-1:0] own_limit;
  logic [Sides-1:0][2:0] less_s8;
  logic [Sides-1:0][2:0] equal_s8;
  logic [Sides-1:0] stronger_s8;
  logic [Sides-1:0] reject_s9;

  assign own_limit = {sidelobe_s7, (EnvelopeFracW - ToleranceFracW)'(0)};

  always_ff @(posedge clk) begin
    for (int side = 0; side < Sides; side++) begin
      logic [CompareW-1:0] limit;
      limit = CompareW'(envelope_product[side]);
      for (int p = 0; p < 3; p++) begin
        if (p < 2) begin
          less_s8[side][p]  <= own_limit[p*PieceW+:PieceW] < limit[p*PieceW+:PieceW];
          equal_s8[side][p] <= own_limit[p*PieceW+:PieceW] == limit[p*PieceW+:PieceW];
        end else begin
          less_s8[side][p]  <= own_limit[CompareW-1:2*PieceW] < limit[CompareW-1:2*PieceW];
          equal_s8[side][p] <= own_limit[CompareW-1:2*PieceW] == limit[CompareW-1:2*PieceW];
        end
      end
      stronger_s8[side] <= stronger_s7[side];
      reject_s9[side] <= !sidelobe_off && stronger_s8[side] && (less_s8[side][2] || (equal_s8[side][2] &&
          (less_s8[side][1] || (equal_s8[side][1] && less_s8[side][0]))));
    end
  end

  logic detect_s10;
  logic [Lat-DetectLat-2:0] detect_q;

  always_ff @(posedge clk) begin
    detect_s10 <= above_a_q[3] && above_b_q[7] && (reject_s9 == '0);
    detect_q   <= {detect_q[Lat-DetectLat-3:0], detect_s10};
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
