module ykp_det_setup
  import ykp_pkg::*;
  import ykp_det_pkg::*;
#(
    localparam int unsigned StepW = 6,
    localparam int unsigned BaseW = RootPosW + NzcW
) (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic setup,
    input logic noise,
    input logic [StepW-1:0] step,

    // root and occasion configuration
    input pdp_done_t job,
    input logic [NzcW-1:0] ncs,
    input logic [FactorW-1:0] thresh_a,
    input logic [ThreshBW-1:0] thresh_b,
    input logic [FactorW-1:0] sidelobe,
    input logic [FactorW-1:0] pre_thresh,
    input logic [GuardW-1:0] guard_cfg,
    input logic [PdpSumW-1:0] noise_sum,

    // windows
    output logic [BaseW-1:0] base_q,
    output logic [WindowCountW-1:0] windows_q,
    output logic [ScaledW-1:0] top_scaled_q,
    output logic [ScaledW-1:0] ncs_scaled_q,
    output logic [BoundW-1:0] ncs_bound,
    output logic [GuardW-1:0] guard_q,

    // thresholds
    output logic [LimitW-1:0] limit_q,
    output logic [ThreshProdW-1:0] thresh_a_sum_q,
    output logic [LimitW-1:0] b_level_q,
    output logic [FactorW-1:0] tolerance
);

  localparam int unsigned SpanW = WindowCountW + NzcW;
  localparam int unsigned PreW = FactorW + PdpSumW;

  logic [NzcW-1:0] nzc;

  assign nzc = job.short_seq ? NzcW'(NzcShort) : NzcW'(NzcLong);

  // shifts per root, floor(nzc / ncs), one quotient bit per cycle
  logic [NzcW-1:0] shift_rem_q;
  logic [NzcW-1:0] shift_quot_q;
  logic [NzcW:0] shift_trial;
  logic [2**$clog2(NzcW)-1:0] nzc_bits;
  logic [$clog2(NzcW)-1:0] shift_bit;
  logic [NzcW-1:0] shifts;

  assign nzc_bits = $bits(nzc_bits)'(nzc);
  assign shift_bit = ($clog2(NzcW))'(NzcW - 1 - int'(step));
  assign shift_trial = {shift_rem_q, nzc_bits[shift_bit]};
  assign shifts = (ncs == '0) ? NzcW'(1) : shift_quot_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      shift_rem_q  <= '0;
      shift_quot_q <= '0;
    end else if (setup && step < StepW'(NzcW)) begin
      if (shift_trial >= {1'b0, ncs}) begin
        shift_rem_q <= NzcW'(shift_trial - {1'b0, ncs});
        shift_quot_q[shift_bit] <= 1'b1;
      end else begin
        shift_rem_q <= shift_trial[NzcW-1:0];
      end
    end
  end

  // window set-up, settled by the end of the set-up phase
  logic [NzcW:0] span_q;
  logic [NzcW:0] top_q;
  logic [1:0][ScaledW-1:0] top_part_q;
  logic [1:0][ScaledW-1:0] ncs_part_q;
  sixteenth_t ncs_sixteenth;
  logic [BaseW-1:0] base_room;

  assign base_room = BaseW'(MaxWindows) - base_q;

  // products by the scale constant in two parts, added a cycle later
  localparam int unsigned ScaleSplit = 9;
  localparam int unsigned ScaleMask = 2 ** ScaleSplit - 1;

  function automatic logic [1:0][ScaledW-1:0] scale_parts(input logic [NzcW:0] x,
                                                          input logic short_seq);
    logic [1:0][ScaledW-1:0] part;
    if (short_seq) begin
      part[0] = ScaledW'(x * (ScaleShort & ScaleMask));
      part[1] = ScaledW'(x * (ScaleShort & ~ScaleMask));
    end else begin
      part[0] = ScaledW'(x * (ScaleLong & ScaleMask));
      part[1] = ScaledW'(x * (ScaleLong & ~ScaleMask));
    end
    return part;
  endfunction
  assign ncs_sixteenth = SixteenthW'((ncs_scaled_q + ScaledW'(2048)) >> 12);
  assign ncs_bound = BoundW'((ncs_sixteenth + SixteenthW'(15)) >> 4);

  // the guard is cut to one point less than the whole points of a window, so that a UE at
  // zero delay still lands in its own window at short Ncs
  localparam int unsigned NcsPointsW = SixteenthW - 4;

  logic [NcsPointsW-1:0] ncs_points;

  assign ncs_points = ncs_sixteenth[SixteenthW-1:4];

  always_ff @(posedge clk) begin
    if (ncs == '0 || ncs_points > NcsPointsW'(guard_cfg)) guard_q <= guard_cfg;
    else if (ncs_points == '0) guard_q <= '0;
    else guard_q <= GuardW'(ncs_points - 1'b1);
  end

  always_ff @(posedge clk) begin
    base_q <= BaseW'(job.root_pos * shifts);
    if (base_q >= BaseW'(MaxWindows)) windows_q <= '0;
    else if (BaseW'(shifts) < base_room) windows_q <= WindowCountW'(shifts);
    else windows_q <= WindowCountW'(base_room);
    span_q <= (NzcW + 1)'(SpanW'(windows_q - 1'b1) * SpanW'(ncs));
    top_q <= {1'b0, nzc} - span_q;
    top_part_q <= scale_parts(top_q, job.short_seq);
    ncs_part_q <= scale_parts({1'b0, ncs}, job.short_seq);
    top_scaled_q <= top_part_q[1] + top_part_q[0];
    ncs_scaled_q <= ncs_part_q[1] + ncs_part_q[0];
  end

  // pre-threshold and absolute threshold per root
  logic [FactorW-1:0] factor_a;
  logic [PdpSumW-1:0] factor_b;
  logic [PreW-1:0] factor_product;
  logic [PreW-1:0] pre_round;
  logic [PreW-1:0] pre_scaled_q;

  assign factor_a = setup ? pre_thresh : thresh_a;
  assign factor_b = setup ? job.total : noise_sum;

  ykp_det_mult #(
      .AW(FactorW),
      .BW(PdpSumW)
  ) u_factor_mult (
      .clk(clk),
      .a(factor_a),
      .b(factor_b),
      .product(factor_product)
  );

  // a point is below when point * M * 256 < PRE_THRESH * total; the quotient is rounded up
  // by an increment on the shifted product, its low half a cycle before its high half
  localparam int unsigned PreLowW = PreW / 2;

  logic [PreW-1:0] pre_shift_q;
  logic pre_up_q;
  logic [PreLowW:0] pre_low_q;
  logic [PreW-PreLowW-1:0] pre_high_q;

  assign pre_round = {pre_high_q + (PreW - PreLowW)'(pre_low_q[PreLowW]), pre_low_q[PreLowW-1:0]};

  always_ff @(posedge clk) begin
    if (setup) begin
      pre_shift_q <= job.short_seq ? (factor_product >> 16) : (factor_product >> 18);
      pre_up_q <= job.short_seq ? (factor_product[15:0] != '0) : (factor_product[17:0] != '0);
      pre_low_q <= {1'b0, pre_shift_q[PreLowW-1:0]} + (PreLowW + 1)'(pre_up_q);
      pre_high_q <= pre_shift_q[PreW-1:PreLowW];
      pre_scaled_q <= pre_round;
      limit_q <= (pre_scaled_q > PreW'(2 ** PdpW)) ? LimitW'(2 ** PdpW) : LimitW'(pre_scaled_q);
    end
    if (noise) thresh_a_sum_q <= factor_product;
  end

  // B compares with peak * 2^exp, so it is scaled by the exponent once per root. The level is at
  // least 1 so that a zero peak never detects, as it would with B = 0.
  logic [  ExpW-1:0] exp_magnitude_q;
  logic [LimitW-1:0] b_mask_q;
  logic [LimitW-1:0] b_sum_q;
  logic [2*PdpW-1:0] b_shifted_q;

  always_ff @(posedge clk) begin
    exp_magnitude_q <= job.root_exp[ExpW-1] ? ExpW'(-job.root_exp) : job.root_exp;
    b_mask_q <= (LimitW'(1) << exp_magnitude_q) - 1'b1;
    b_sum_q <= {1'b0, thresh_b} + b_mask_q;
    b_shifted_q <= {{PdpW{1'b0}}, thresh_b} << exp_magnitude_q;
    if (thresh_b == '0) b_level_q <= LimitW'(1);
    else if (!job.root_exp[ExpW-1]) b_level_q <= b_sum_q >> exp_magnitude_q;
    else if (b_shifted_q[2*PdpW-1:PdpW] != '0) b_level_q <= LimitW'(2 ** PdpW);
    else b_level_q <= LimitW'(b_shifted_q);
  end

  // reciprocal of the sidelobe margin, one quotient bit per cycle
  localparam int unsigned RecipW = 21;
  localparam int unsigned RecipStepW = 5;

  logic [RecipStepW-1:0] recip_step_q;
  logic [FactorW-1:0] recip_rem_q;
  logic [RecipW-1:0] recip_quot_q;
  logic [FactorW:0] recip_trial;
  logic recip_fits;

  assign recip_trial = {recip_rem_q, recip_step_q == '0};
  assign recip_fits  = (recip_trial >= {1'b0, sidelobe});
  assign tolerance   = (recip_quot_q[RecipW-1:FactorW] != '0) ? '1 : recip_quot_q[FactorW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_step_q <= RecipStepW'(RecipW);
    end else if (accept) begin
      recip_step_q <= '0;
    end else if (recip_step_q < RecipStepW'(RecipW)) begin
      recip_step_q <= recip_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      recip_rem_q  <= '0;
      recip_quot_q <= '0;
    end else if (recip_step_q < RecipStepW'(RecipW)) begin
      recip_rem_q  <= recip_fits ? FactorW'(recip_trial - {1'b0, sidelobe}) : recip_trial[FactorW-1:0];
      recip_quot_q <= {recip_quot_q[RecipW-2:0], recip_fits};
    end
  end

  logic unused_job;
  assign unused_job = ^{job.cell_id, job.slot, job.kind, job.pdp_buf, job.status, job.root};

endmodule
