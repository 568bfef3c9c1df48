module ykp_rootgen_prep
  import ykp_pkg::*;
#(
    parameter int unsigned PhaseModW = NzcW + 1
) (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    output logic req_ready,
    input root_t req_root,
    input logic req_short,
    output logic ready_short,
    output logic [PhaseModW-1:0] ready_phase,
    output logic [PhaseModW-1:0] ready_step,
    output logic [PhaseModW-1:0] ready_two_a,
    output logic [PhaseModW-1:0] ready_a_plus_b
);

  localparam int unsigned ExpBits = NzcW;
  localparam logic [PhaseModW-1:0] One = PhaseModW'(1);

  typedef enum logic [3:0] {
    PrepIdle,
    PrepSquare,
    PrepTimesRoot,
    PrepInvSquare,
    PrepA,
    PrepB,
    PrepCentreA,
    PrepCentrePhase,
    PrepCommit
  } prep_state_e;

  prep_state_e state_q;
  logic short_q;
  logic [PhaseModW-1:0] root_q;
  logic [PhaseModW-1:0] inverse_q;
  logic [PhaseModW-1:0] inv_square_q;
  logic [PhaseModW-1:0] a_q;
  logic [PhaseModW-1:0] b_q;
  logic [PhaseModW-1:0] centre_q;
  logic [PhaseModW-1:0] phase_q;
  logic [$clog2(ExpBits)-1:0] bit_q;

  logic [PhaseModW-1:0] nzc;
  logic [PhaseModW-1:0] two_nzc;
  logic [PhaseModW-1:0] half_index;
  logic [2**$clog2(ExpBits)-1:0] exponent;

  logic mul_start;
  logic [PhaseModW-1:0] mul_multiplicand;
  logic [PhaseModW-1:0] mul_multiplier;
  logic [PhaseModW-1:0] mul_modulus;
  logic mul_busy;
  logic mul_done;
  logic [PhaseModW-1:0] mul_product;

  logic [PhaseModW:0] centre_sum;
  logic [PhaseModW:0] step_sum;
  logic [PhaseModW:0] a_plus_b_sum;
  logic [PhaseModW:0] two_a_sum;
  logic exponent_bit;
  logic last_bit;

  // per-length constants; the inverse is root^(nzc-2) mod nzc
  assign nzc = short_q ? PhaseModW'(NzcShort) : PhaseModW'(NzcLong);
  assign two_nzc = {nzc[PhaseModW-2:0], 1'b0};
  assign half_index = {1'b0, nzc[PhaseModW-1:1]};
  assign exponent = short_q ? $bits(exponent)'(NzcShort - 2) : $bits(exponent)'(NzcLong - 2);
  assign exponent_bit = exponent[bit_q];
  assign last_bit = (bit_q == '0);

  // operand selection per step
  always_comb begin
    mul_multiplicand = inverse_q;
    mul_multiplier = inverse_q;
    mul_modulus = nzc;
    unique case (state_q)
      PrepTimesRoot: begin
        mul_multiplicand = root_q;
      end
      PrepInvSquare: begin
        mul_modulus = two_nzc;
      end
      PrepA: begin
        mul_multiplicand = inv_square_q;
        mul_multiplier = root_q;
        mul_modulus = two_nzc;
      end
      PrepB: begin
        mul_multiplicand = root_q;
        mul_modulus = two_nzc;
      end
      PrepCentreA: begin
        mul_multiplicand = a_q;
        mul_multiplier = half_index;
        mul_modulus = two_nzc;
      end
      PrepCentrePhase: begin
        mul_multiplicand = centre_q;
        mul_multiplier = half_index;
        mul_modulus = two_nzc;
      end
      default: ;
    endcase
  end

  ykp_rootgen_modmul #(
      .ValueW(PhaseModW)
  ) u_modmul (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start),
      .multiplicand(mul_multiplicand),
      .multiplier(mul_multiplier),
      .modulus(mul_modulus),
      .busy(mul_busy),
      .done(mul_done),
      .product(mul_product)
  );

  // modular sums below 2 nzc
  assign centre_sum = {1'b0, mul_product} + {1'b0, b_q};
  assign step_sum = (a_q[0] ? {1'b0, nzc} : '0) + {1'b0, b_q};
  assign a_plus_b_sum = {1'b0, a_q} + {1'b0, b_q};
  assign two_a_sum = {a_q, 1'b0};

  function automatic logic [PhaseModW-1:0] wrap(input logic [PhaseModW:0] sum,
                                                input logic [PhaseModW-1:0] modulus);
    if (sum >= {1'b0, modulus}) return PhaseModW'(sum - {1'b0, modulus});
    return sum[PhaseModW-1:0];
  endfunction

  assign req_ready = rst_n && (state_q == PrepIdle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PrepIdle;
      mul_start <= 1'b0;
      bit_q <= '0;
      short_q <= 1'b0;
    end else begin
      mul_start <= 1'b0;
      unique case (state_q)
        PrepIdle: begin
          if (req_valid) begin
            short_q <= req_short;
            bit_q <= ($clog2(ExpBits))'(ExpBits - 1);
            state_q <= PrepSquare;
            mul_start <= 1'b1;
          end
        end
        PrepSquare: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            if (exponent_bit) state_q <= PrepTimesRoot;
            else if (last_bit) state_q <= PrepInvSquare;
            else bit_q <= bit_q - 1'b1;
          end
        end
        PrepTimesRoot: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            if (last_bit) begin
              state_q <= PrepInvSquare;
            end else begin
              bit_q   <= bit_q - 1'b1;
              state_q <= PrepSquare;
            end
          end
        end
        PrepInvSquare: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            state_q   <= PrepA;
          end
        end
        PrepA: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            state_q   <= PrepB;
          end
        end
        PrepB: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            state_q   <= PrepCentreA;
          end
        end
        PrepCentreA: begin
          if (mul_done) begin
            mul_start <= 1'b1;
            state_q   <= PrepCentrePhase;
          end
        end
        PrepCentrePhase: begin
          if (mul_done) state_q <= PrepCommit;
        end
        PrepCommit: state_q <= PrepIdle;
        default: state_q <= PrepIdle;
      endcase
    end
  end

  // datapath registers
  always_ff @(posedge clk) begin
    if (state_q == PrepIdle && req_valid) begin
      root_q <= PhaseModW'(req_root);
      inverse_q <= One;
    end
    if (mul_done) begin
      unique case (state_q)
        PrepSquare, PrepTimesRoot: inverse_q <= mul_product;
        PrepInvSquare: inv_square_q <= mul_product;
        PrepA: a_q <= mul_product;
        PrepB: b_q <= mul_product;
        PrepCentreA: centre_q <= wrap(centre_sum, two_nzc);
        PrepCentrePhase: phase_q <= mul_product;
        default: ;
      endcase
    end
  end

  // prepared root, replaced only when a preparation completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_short <= 1'b0;
      ready_phase <= '0;
      ready_step <= '0;
      ready_two_a <= '0;
      ready_a_plus_b <= '0;
    end else if (state_q == PrepCommit) begin
      ready_short <= short_q;
      ready_phase <= phase_q;
      ready_step <= wrap(step_sum, two_nzc);
      ready_two_a <= wrap(two_a_sum, two_nzc);
      ready_a_plus_b <= wrap(a_plus_b_sum, two_nzc);
    end
  end

  logic unused_busy;
  assign unused_busy = mul_busy;

endmodule
