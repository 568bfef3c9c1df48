module ykp_ul_chest_front
  import ykp_ul_pkg::*;
#(
    parameter int unsigned PW = 18
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    input logic [2:0] spacing,
    input logic [1:0] centre,
    input logic [2:0] shift,
    input logic [ScW-1:0] last_k,
    input logic [ScW-1:0] last_group,
    input logic [LayerCountW-1:0] layers,
    input logic [MaxLayers-1:0][ShiftW-1:0] cyclic_shift,
    input logic [MaxLayers-1:0] occ_neg,

    input logic in_valid,
    input logic [1:0] in_pass,
    input sample_t [NumAntennas-1:0] in_data,
    input ref_t in_ref,

    output logic out_valid,
    output logic [1:0] out_pass,
    output logic [ScW-1:0] out_group,
    output logic [LayerW-1:0] out_layer,
    output logic out_last,
    output logic signed [NumAntennas-1:0][1:0][PW-1:0] out_value,
    output logic busy
);

  localparam int unsigned ZW = 18;
  localparam int unsigned VW = 19;
  localparam int unsigned SumW = 24;
  localparam int unsigned ProductW = 2 * SampleW;
  localparam int unsigned MultStages = 2;

  typedef struct packed {
    logic [1:0] pass;
    logic first;
    logic latch_s;
    logic latch_b;
    logic event_inner;
    logic event_head;
    logic event_tail;
    logic [ScW-1:0] group;
    logic [MaxLayers-1:0][3:0] rotation;
  } tag_t;

  // index counters of the pass
  logic [ScW-1:0] k_q;
  logic [2:0] kmod_q;
  logic [ScW-1:0] grp_q;
  logic [MaxLayers-1:0][3:0] rot_q;
  logic [2:0] latch_s_mod;
  logic [MaxLayers-1:0][3:0] rot_now;
  tag_t in_tag;

  assign latch_s_mod = (centre == 2'd0) ? spacing - 3'd1 : 3'(centre) - 3'd1;

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) rot_now[l] = (k_q == '0) ? 4'd0 : rot_q[l];
  end

  always_comb begin
    in_tag.pass = in_pass;
    in_tag.first = k_q == '0;
    in_tag.latch_s = kmod_q == latch_s_mod;
    in_tag.latch_b = (kmod_q == spacing - 3'd1) && (k_q != last_k);
    in_tag.event_head = (spacing != 3'd1) && (k_q == ScW'(spacing) - 1'b1);
    in_tag.event_tail = (spacing > 3'd2) && (k_q == last_k);
    in_tag.event_inner = 1'b0;
    in_tag.group = grp_q;
    if (spacing == 3'd1) begin
      in_tag.event_inner = 1'b1;
    end else if (centre == 2'd0) begin
      in_tag.event_inner = (kmod_q == spacing - 3'd1) && (grp_q != '0);
    end else begin
      in_tag.event_inner = (kmod_q == 3'(centre) - 3'd1) && (grp_q >= ScW'(2));
      in_tag.group = grp_q - 1'b1;
    end
    if (in_tag.event_head) in_tag.group = '0;
    if (in_tag.event_tail) in_tag.group = last_group;
    in_tag.rotation = rot_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      k_q <= '0;
      kmod_q <= '0;
      grp_q <= '0;
      rot_q <= '0;
    end else if (in_valid) begin
      if (k_q == last_k) begin
        k_q <= '0;
        kmod_q <= '0;
        grp_q <= '0;
      end else begin
        k_q <= k_q + 1'b1;
        if (kmod_q == spacing - 3'd1) begin
          kmod_q <= '0;
          grp_q  <= grp_q + 1'b1;
        end else begin
          kmod_q <= kmod_q + 1'b1;
        end
      end
      for (int l = 0; l < MaxLayers; l++) begin
        logic [4:0] next;
        next = {1'b0, rot_now[l]} + {1'b0, cyclic_shift[l]};
        rot_q[l] <= (next >= 5'd12) ? 4'(next - 5'd12) : next[3:0];
      end
    end
  end

  // tag pipeline: input register, two multiplier stages, z, sqrt(3) terms, v, integrators
  localparam int unsigned TagStages = 7;
  logic [TagStages-1:0] valid_q;
  tag_t [TagStages-1:0] tag_q;
  sample_t [NumAntennas-1:0] data_q;
  ref_t ref_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) valid_q <= '0;
    else valid_q <= {valid_q[TagStages-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    tag_q <= {tag_q[TagStages-2:0], in_tag};
    if (in_valid) begin
      data_q <= in_data;
      ref_q  <= in_ref;
    end
  end

  // least squares
  logic signed [NumAntennas-1:0][3:0][ProductW-1:0] product;

  for (genvar a = 0; a < NumAntennas; a++) begin : g_ls
    ykp_fe_mult #(
        .AW(SampleW),
        .BW(RefW),
        .Stages(MultStages)
    ) u_ii (
        .clk(clk),
        .a(data_q[a].i),
        .b(ref_q.i),
        .product(product[a][0])
    );
    ykp_fe_mult #(
        .AW(SampleW),
        .BW(RefW),
        .Stages(MultStages)
    ) u_qq (
        .clk(clk),
        .a(data_q[a].q),
        .b(ref_q.q),
        .product(product[a][1])
    );
    ykp_fe_mult #(
        .AW(SampleW),
        .BW(RefW),
        .Stages(MultStages)
    ) u_qi (
        .clk(clk),
        .a(data_q[a].q),
        .b(ref_q.i),
        .product(product[a][2])
    );
    ykp_fe_mult #(
        .AW(SampleW),
        .BW(RefW),
        .Stages(MultStages)
    ) u_iq (
        .clk(clk),
        .a(data_q[a].i),
        .b(ref_q.q),
        .product(product[a][3])
    );
  end

  function automatic logic signed [ZW-1:0] round_ls(input logic signed [ProductW:0] sum);
    logic signed [ProductW:0] biased;
    biased = sum + (ProductW + 1)'(1 <<< 12);
    return ZW'(biased >>> 13);
  endfunction

  logic signed [NumAntennas-1:0][1:0][ZW-1:0] z_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NumAntennas; a++) begin
      z_q[a][0] <= round_ls(
          (ProductW + 1)'($signed(product[a][0])) + (ProductW + 1)'($signed(product[a][1]))
      );
      z_q[a][1] <= round_ls(
          (ProductW + 1)'($signed(product[a][2])) - (ProductW + 1)'($signed(product[a][3]))
      );
    end
  end

  // sqrt(3) x, with 56756 = 2^16 - 2^13 - 2^9 - 2^6 - 2^3 - 2^2
  function automatic logic signed [VW-1:0] root_three(input logic signed [ZW-1:0] value);
    logic signed [ZW+17:0] wide;
    wide = (ZW + 18)'(value);
    wide = (wide <<< 16) - (wide <<< 13) - (wide <<< 9) - (wide <<< 6) - (wide <<< 3) -
        (wide <<< 2) + (ZW + 18)'(1 <<< 14);
    return VW'(wide >>> 15);
  endfunction

  logic signed [NumAntennas-1:0][1:0][ZW-1:0] z_d;
  logic signed [NumAntennas-1:0][1:0][VW-1:0] h_q;

  always_ff @(posedge clk) begin
    z_d <= z_q;
    for (int a = 0; a < NumAntennas; a++) begin
      h_q[a][0] <= root_three(z_q[a][0]);
      h_q[a][1] <= root_three(z_q[a][1]);
    end
  end

  // cyclic shift rotation by -30 degrees times m, then the OCC sign
  function automatic logic signed [1:0][VW-1:0] rotate(
      input logic signed [ZW-1:0] x, input logic signed [ZW-1:0] y, input logic signed [VW-1:0] hx,
      input logic signed [VW-1:0] hy, input logic [3:0] m, input logic negate);
    logic signed [VW-1:0] x1;
    logic signed [VW-1:0] y1;
    logic signed [VW-1:0] x2;
    logic signed [VW-1:0] y2;
    logic signed [VW-1:0] u_i;
    logic signed [VW-1:0] u_q;
    x1 = VW'(x);
    y1 = VW'(y);
    x2 = x1 <<< 1;
    y2 = y1 <<< 1;
    unique case (m)
      4'd0: begin
        u_i = x2;
        u_q = y2;
      end
      4'd1: begin
        u_i = hx + y1;
        u_q = hy - x1;
      end
      4'd2: begin
        u_i = x1 + hy;
        u_q = y1 - hx;
      end
      4'd3: begin
        u_i = y2;
        u_q = -x2;
      end
      4'd4: begin
        u_i = hy - x1;
        u_q = -y1 - hx;
      end
      4'd5: begin
        u_i = y1 - hx;
        u_q = -hy - x1;
      end
      4'd6: begin
        u_i = -x2;
        u_q = -y2;
      end
      4'd7: begin
        u_i = -hx - y1;
        u_q = x1 - hy;
      end
      4'd8: begin
        u_i = -x1 - hy;
        u_q = hx - y1;
      end
      4'd9: begin
        u_i = -y2;
        u_q = x2;
      end
      4'd10: begin
        u_i = x1 - hy;
        u_q = y1 + hx;
      end
      default: begin
        u_i = hx - y1;
        u_q = hy + x1;
      end
    endcase
    if (negate) return {-u_q, -u_i};
    return {u_q, u_i};
  endfunction

  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][VW-1:0] v_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < MaxLayers; l++) begin
      for (int a = 0; a < NumAntennas; a++) begin
        v_q[l][a] <=
            rotate(z_d[a][0], z_d[a][1], h_q[a][0], h_q[a][1], tag_q[4].rotation[l], occ_neg[l]);
      end
    end
  end

  // running sums, kept modulo 2^24 because every result fits 24 bits. The double sum is held one
  // subcarrier behind (second_lag_q), so that each sum adds two registers, and its current value
  // is second_lag_q + first_q.
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] first_q;
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] second_lag_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      for (int l = 0; l < MaxLayers; l++) begin
        for (int a = 0; a < NumAntennas; a++) begin
          for (int c = 0; c < 2; c++) begin
            if (tag_q[5].first) begin
              first_q[l][a][c] <= SumW'($signed(v_q[l][a][c]));
              second_lag_q[l][a][c] <= '0;
            end else begin
              first_q[l][a][c] <= first_q[l][a][c] + SumW'($signed(v_q[l][a][c]));
              second_lag_q[l][a][c] <= second_lag_q[l][a][c] + first_q[l][a][c];
            end
          end
        end
      end
    end
  end

  // three rows to a sum row and a carry row, with a carry in at bit 0
  function automatic logic [1:0][SumW-1:0] compress(
      input logic [SumW-1:0] row_a, input logic [SumW-1:0] row_b, input logic [SumW-1:0] row_c,
      input logic carry_in);
    logic [SumW-2:0] majority;
    majority = (row_a[SumW-2:0] & row_b[SumW-2:0]) | (row_a[SumW-2:0] & row_c[SumW-2:0]) |
        (row_b[SumW-2:0] & row_c[SumW-2:0]);
    return {{majority, carry_in}, row_a ^ row_b ^ row_c};
  endfunction

  function automatic logic signed [SumW-1:0] times_spacing(input logic signed [SumW-1:0] value,
                                                           input logic [2:0] factor);
    unique case (factor)
      3'd2: return value <<< 1;
      3'd3: return value + (value <<< 1);
      3'd4: return value <<< 2;
      3'd6: return (value <<< 1) + (value <<< 2);
      default: return value;
    endcase
  endfunction

  // group sums at the sampling points
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] sample_a_q;
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] sample_b_q;
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] start_scaled_q;
  logic event_valid;
  tag_t event_tag;
  logic pending_q;
  logic serve_pending;
  logic take;
  logic [2:0] emit_left_q;

  assign event_tag = tag_q[6];

  logic unused_rotation;
  assign unused_rotation = ^event_tag.rotation;
  assign event_valid = valid_q[6] &&
      (event_tag.event_inner || event_tag.event_head || event_tag.event_tail);
  assign serve_pending = pending_q && !event_valid && (emit_left_q <= 3'd1);
  assign take = (event_valid || serve_pending) && (emit_left_q <= 3'd1);

  always_ff @(posedge clk) begin
    if (valid_q[6] && event_tag.latch_s) begin
      for (int l = 0; l < MaxLayers; l++) begin
        for (int a = 0; a < NumAntennas; a++) begin
          for (int c = 0; c < 2; c++) begin
            sample_a_q[l][a][c] <= second_lag_q[l][a][c] + first_q[l][a][c];
          end
        end
      end
      sample_b_q <= event_tag.first ? '0 : sample_a_q;
    end else if (valid_q[6] && event_tag.first) begin
      sample_a_q <= '0;
      sample_b_q <= '0;
    end
    if (valid_q[6] && event_tag.latch_b) begin
      for (int l = 0; l < MaxLayers; l++) begin
        for (int a = 0; a < NumAntennas; a++) begin
          for (int c = 0; c < 2; c++) begin
            start_scaled_q[l][a][c] <= times_spacing(first_q[l][a][c], spacing);
          end
        end
      end
    end
  end

  // the group value is kept as a sum row and a carry row and added in the output stage, because
  // four rows and a select do not fit the cycle. The start sum is scaled by G as it is latched.
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] group_sum;
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] group_carry;
  logic fallback_head;
  logic fallback_tail;

  assign fallback_head = event_valid && event_tag.event_head;
  assign fallback_tail = serve_pending || (event_valid && event_tag.event_tail);

  always_comb begin
    for (int l = 0; l < MaxLayers; l++) begin
      for (int a = 0; a < NumAntennas; a++) begin
        for (int c = 0; c < 2; c++) begin
          logic [SumW-1:0] row_a;
          logic [SumW-1:0] row_b;
          logic [SumW-1:0] row_c;
          logic [SumW-1:0] row_d;
          logic carry_in;
          logic [SumW-1:0] running;
          logic [SumW-1:0] mid;
          logic [SumW-1:0] old;
          logic [1:0][SumW-1:0] partial;
          logic [1:0][SumW-1:0] rows;
          running = first_q[l][a][c];
          mid = event_tag.first ? '0 : sample_a_q[l][a][c];
          old = event_tag.first ? '0 : sample_b_q[l][a][c];
          if (fallback_head || fallback_tail) begin
            unique case (spacing)
              3'd2: begin
                row_a = running << 1;
                row_b = '0;
              end
              3'd3: begin
                row_a = running;
                row_b = running << 1;
              end
              3'd4: begin
                row_a = running << 2;
                row_b = '0;
              end
              3'd6: begin
                row_a = running << 1;
                row_b = running << 2;
              end
              default: begin
                row_a = running;
                row_b = '0;
              end
            endcase
            row_c = fallback_head ? '0 : ~start_scaled_q[l][a][c];
            row_d = '0;
            carry_in = !fallback_head;
          end else begin
            row_a = second_lag_q[l][a][c];
            row_b = running;
            row_c = ~(mid << 1);
            row_d = old;
            carry_in = 1'b1;
          end
          partial = compress(row_a, row_b, row_c, carry_in);
          rows = compress(partial[0], partial[1], row_d, 1'b0);
          group_sum[l][a][c] = rows[0];
          group_carry[l][a][c] = rows[1];
        end
      end
    end
  end

  // one layer per cycle
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] snap_sum_q;
  logic signed [MaxLayers-1:0][NumAntennas-1:0][1:0][SumW-1:0] snap_carry_q;
  logic [1:0] snap_pass_q;
  logic [ScW-1:0] snap_group_q;
  logic [1:0] emit_layer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      pending_q <= 1'b0;
    end else if (serve_pending) begin
      pending_q <= 1'b0;
    end else if (event_valid && !take) begin
      pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      emit_left_q <= '0;
    end else if (take) begin
      emit_left_q <= layers;
    end else if (emit_left_q != '0) begin
      emit_left_q <= emit_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      snap_sum_q   <= group_sum;
      snap_carry_q <= group_carry;
      snap_pass_q  <= serve_pending ? snap_pass_q : event_tag.pass;
      snap_group_q <= serve_pending ? last_group : event_tag.group;
      emit_layer_q <= '0;
    end else if (emit_left_q != '0) begin
      emit_layer_q <= emit_layer_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) out_valid <= 1'b0;
    else out_valid <= emit_left_q != '0;
  end

  always_ff @(posedge clk) begin
    out_pass  <= snap_pass_q;
    out_group <= snap_group_q;
    out_layer <= emit_layer_q;
    out_last  <= (snap_group_q == last_group) && (emit_left_q == 3'd1);
    for (int a = 0; a < NumAntennas; a++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [SumW-1:0] rounded;
        rounded = snap_sum_q[emit_layer_q][a][c] + snap_carry_q[emit_layer_q][a][c] +
            (SumW'(1) <<< shift);
        out_value[a][c] <= PW'(rounded >>> (shift + 3'd1));
      end
    end
  end

  assign busy = (valid_q != '0) || pending_q || (emit_left_q != '0) || out_valid;

endmodule
