module ykp_rootgen
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_root_if.gen root
);

  localparam int unsigned PhaseModW = NzcW + 1;
  localparam int unsigned StartDelay = RootGenLat - 5;
  localparam int unsigned Lanes = 2;

  // preparation of the next root
  logic prepared_short;
  logic [PhaseModW-1:0] prepared_phase;
  logic [PhaseModW-1:0] prepared_step;
  logic [PhaseModW-1:0] prepared_two_a;
  logic [PhaseModW-1:0] prepared_a_plus_b;

  ykp_rootgen_prep #(
      .PhaseModW(PhaseModW)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(root.prep_valid),
      .req_ready(root.prep_ready),
      .req_root(root.prep_root),
      .req_short(root.prep_short),
      .ready_short(prepared_short),
      .ready_phase(prepared_phase),
      .ready_step(prepared_step),
      .ready_two_a(prepared_two_a),
      .ready_a_plus_b(prepared_a_plus_b)
  );

  // the root is taken at start, so a preparation completing during the delay has no effect
  logic [StartDelay-1:0] start_delay_q;
  logic stream_short_q;
  logic [PhaseModW-1:0] stream_phase_q;
  logic [PhaseModW-1:0] stream_step_q;
  logic [PhaseModW-1:0] stream_two_a_q;
  logic [PhaseModW-1:0] stream_a_plus_b_q;
  logic lane_load;

  always_ff @(posedge clk) begin
    if (!rst_n) start_delay_q <= '0;
    else start_delay_q <= {start_delay_q[StartDelay-2:0], root.start};
  end

  always_ff @(posedge clk) begin
    if (root.start) begin
      stream_short_q <= prepared_short;
      stream_phase_q <= prepared_phase;
      stream_step_q <= prepared_step;
      stream_two_a_q <= prepared_two_a;
      stream_a_plus_b_q <= prepared_a_plus_b;
    end
  end

  assign lane_load = start_delay_q[StartDelay-1];

  // lane 0 starts at the centre subcarrier, lane 1 half a transform later
  logic  [ Lanes-1:0] lane_valid;
  cplx_t [ Lanes-1:0] lane_bin;
  logic  [PointW-1:0] centre_index;
  logic  [PointW-1:0] upper_index;

  assign centre_index = stream_short_q ? PointW'((NzcShort - 1) / 2) : PointW'((NzcLong - 1) / 2);
  assign upper_index = stream_short_q ? PointW'((NzcShort - 1) / 2 + FftShort / 2) :
      PointW'((NzcLong - 1) / 2 + FftLong / 2);

  ykp_rootgen_lane #(
      .PhaseModW(PhaseModW)
  ) u_lane_low (
      .clk(clk),
      .rst_n(rst_n),
      .load(lane_load),
      .load_short(stream_short_q),
      .load_index(centre_index),
      .load_phase(stream_phase_q),
      .load_step(stream_step_q),
      .load_two_a(stream_two_a_q),
      .load_a_plus_b(stream_a_plus_b_q),
      .bin_valid(lane_valid[0]),
      .bin(lane_bin[0])
  );

  // the upper lane starts in the unoccupied band, so its phase is loaded as zero
  ykp_rootgen_lane #(
      .PhaseModW(PhaseModW)
  ) u_lane_high (
      .clk(clk),
      .rst_n(rst_n),
      .load(lane_load),
      .load_short(stream_short_q),
      .load_index(upper_index),
      .load_phase('0),
      .load_step('0),
      .load_two_a(stream_two_a_q),
      .load_a_plus_b(stream_a_plus_b_q),
      .bin_valid(lane_valid[1]),
      .bin(lane_bin[1])
  );

  assign root.bin_valid = lane_valid[0];
  assign root.bin = lane_bin;

  logic unused_lane_valid;
  assign unused_lane_valid = lane_valid[1];

endmodule
