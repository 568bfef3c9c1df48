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

  localparam int unsigned ValueW = NzcW;
  localparam logic [ValueW-1:0] One = ValueW'(1);
  localparam logic [ValueW-1:0] Two = ValueW'(2);

  typedef enum logic [2:0] {
    PrepIdle,
    PrepInverse,
    PrepResidue,
    PrepQuarter,
    PrepCommit
  } prep_state_e;

  prep_state_e state_q;
  logic short_q;
  logic root_odd_q;
  logic [ValueW-1:0] left_q;
  logic [ValueW-1:0] right_q;
  logic [ValueW-1:0] left_coef_q;
  logic [ValueW-1:0] right_coef_q;
  logic [ValueW-1:0] inverse_q;
  logic [PhaseModW-1:0] a_q;
  logic [PhaseModW-1:0] b_q;
  logic [ValueW-1:0] offset_q;
  logic [ValueW-1:0] quarter_q;

  logic [ValueW-1:0] nzc;
  logic [PhaseModW-1:0] nzc_wide;
  logic [PhaseModW-1:0] two_nzc;
  logic [ValueW-1:0] nzc_half_up;

  assign nzc = short_q ? ValueW'(NzcShort) : ValueW'(NzcLong);
  assign nzc_wide = {1'b0, nzc};
  assign two_nzc = {nzc, 1'b0};
  assign nzc_half_up = short_q ? ValueW'((NzcShort + 1) / 2) : ValueW'((NzcLong + 1) / 2);

  // x/2 and x - y modulo the odd nzc, for residues below nzc
  // an odd x gives (x + nzc) / 2, formed as x div 2 + (nzc + 1) / 2
  function automatic logic [ValueW-1:0] half_mod(input logic [ValueW-1:0] value,
                                                 input logic [ValueW-1:0] half_up);
    return (value >> 1) + (value[0] ? half_up : '0);
  endfunction

  function automatic logic [ValueW-1:0] sub_mod(input logic [ValueW-1:0] minuend,
                                                input logic [ValueW-1:0] subtrahend,
                                                input logic [ValueW-1:0] modulus);
    logic [ValueW:0] difference;
    difference = {1'b0, minuend} - {1'b0, subtrahend};
    if (difference[ValueW]) difference = difference + {1'b0, modulus};
    return difference[ValueW-1:0];
  endfunction

  function automatic logic [PhaseModW-1:0] wrap(input logic [PhaseModW:0] sum,
                                                input logic [PhaseModW-1:0] modulus);
    if (sum >= {1'b0, modulus}) return PhaseModW'(sum - {1'b0, modulus});
    return sum[PhaseModW-1:0];
  endfunction

  // binary extended euclid: left = left_coef * u and right = right_coef * u, both mod nzc
  logic left_one;
  logic right_one;
  logic left_zero;
  logic inverse_found;
  logic [ValueW-1:0] left_next;
  logic [ValueW-1:0] right_next;
  logic [ValueW-1:0] left_coef_next;
  logic [ValueW-1:0] right_coef_next;

  assign left_one = left_q == One;
  assign right_one = right_q == One;
  assign left_zero = left_q == '0;
  // a root that shares a factor with nzc reaches zero; it is a usage error and ends the search
  assign inverse_found = left_one || right_one || left_zero;

  always_comb begin
    left_next = left_q;
    right_next = right_q;
    left_coef_next = left_coef_q;
    right_coef_next = right_coef_q;
    if (!left_q[0]) begin
      left_next = left_q >> 1;
      left_coef_next = half_mod(left_coef_q, nzc_half_up);
    end else if (!right_q[0]) begin
      right_next = right_q >> 1;
      right_coef_next = half_mod(right_coef_q, nzc_half_up);
    end else if (left_q >= right_q) begin
      left_next = left_q - right_q;
      left_coef_next = sub_mod(left_coef_q, right_coef_q, nzc);
    end else begin
      right_next = right_q - left_q;
      right_coef_next = sub_mod(right_coef_q, left_coef_q, nzc);
    end
  end

  // residues of a, b and the centre phase
  logic a_odd;
  logic b_odd;
  logic phase_odd;
  logic [PhaseModW-1:0] phase_value;
  logic [PhaseModW:0] step_sum;
  logic [PhaseModW:0] two_a_sum;
  logic [PhaseModW:0] a_plus_b_sum;

  // a = u * inverse^2 and b = u * inverse mod 2 nzc: a is the inverse mod nzc and b is 1,
  // and the parity of both is that of u * inverse
  assign a_odd = root_odd_q && inverse_q[0];
  assign b_odd = a_odd;

  // phase at k0 = (nzc - 1) / 2 is (inverse - 2) / 4 mod nzc, with the parity of a + b
  assign phase_odd = a_q[0] ^ b_q[0];
  assign phase_value = {1'b0, quarter_q} + ((quarter_q[0] != phase_odd) ? nzc_wide : '0);

  assign step_sum = (a_q[0] ? {1'b0, nzc_wide} : '0) + {1'b0, b_q};
  assign two_a_sum = {a_q, 1'b0};
  assign a_plus_b_sum = {1'b0, a_q} + {1'b0, b_q};

  assign req_ready = rst_n && (state_q == PrepIdle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PrepIdle;
      short_q <= 1'b0;
    end else begin
      unique case (state_q)
        PrepIdle: begin
          if (req_valid) begin
            short_q <= req_short;
            state_q <= PrepInverse;
          end
        end
        PrepInverse: if (inverse_found) state_q <= PrepResidue;
        PrepResidue: state_q <= PrepQuarter;
        PrepQuarter: state_q <= PrepCommit;
        PrepCommit: state_q <= PrepIdle;
        default: state_q <= PrepIdle;
      endcase
    end
  end

  // datapath registers
  always_ff @(posedge clk) begin
    unique case (state_q)
      PrepIdle: begin
        if (req_valid) begin
          root_odd_q <= req_root[0];
          left_q <= req_root;
          right_q <= req_short ? ValueW'(NzcShort) : ValueW'(NzcLong);
          left_coef_q <= One;
          right_coef_q <= '0;
        end
      end
      PrepInverse: begin
        if (inverse_found) begin
          inverse_q <= (right_one && !left_one) ? right_coef_q : left_coef_q;
        end else begin
          left_q <= left_next;
          right_q <= right_next;
          left_coef_q <= left_coef_next;
          right_coef_q <= right_coef_next;
        end
      end
      PrepResidue: begin
        a_q <= {1'b0, inverse_q} + ((inverse_q[0] && !a_odd) ? nzc_wide : '0);
        b_q <= b_odd ? PhaseModW'(1) : nzc_wide + PhaseModW'(1);
        offset_q <= (inverse_q >= Two) ? inverse_q - Two : inverse_q + nzc - Two;
      end
      PrepQuarter: begin
        quarter_q <= half_mod(half_mod(offset_q, nzc_half_up), nzc_half_up);
      end
      default: ;
    endcase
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
      ready_phase <= phase_value;
      ready_step <= wrap(step_sum, two_nzc);
      ready_two_a <= wrap(two_a_sum, two_nzc);
      ready_a_plus_b <= wrap(a_plus_b_sum, two_nzc);
    end
  end

endmodule
