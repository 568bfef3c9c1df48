module ykp_rootgen_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_root_if.gen root
);

  localparam int unsigned PrepLimit = 28;
  localparam int unsigned CheckCountW = 10;

  // preparation tracking
  logic prep_busy_q;
  logic prep_short_q;
  logic prepared_q;
  logic prepared_short_q;
  logic [CheckCountW-1:0] prep_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_busy_q <= 1'b0;
      prep_short_q <= 1'b0;
      prepared_q <= 1'b0;
      prepared_short_q <= 1'b0;
      prep_cycles_q <= '0;
    end else if (root.prep_valid && root.prep_ready) begin
      prep_busy_q   <= 1'b1;
      prep_short_q  <= root.prep_short;
      prep_cycles_q <= '0;
    end else if (prep_busy_q) begin
      prep_cycles_q <= prep_cycles_q + 1'b1;
      if (root.prep_ready) begin
        prep_busy_q <= 1'b0;
        prepared_q <= 1'b1;
        prepared_short_q <= prep_short_q;
      end
    end
  end

  // stream tracking: pairs still to be started and bins still to come
  logic [CheckCountW-1:0] start_left_q;
  logic [RootGenLat+FftLong/2:0] expect_valid_q;
  logic [CheckCountW-1:0] stream_pairs;
  logic prepared_now;
  logic short_now;

  // a preparation completing in this cycle already serves a start in this cycle
  assign prepared_now = prepared_q || (prep_busy_q && root.prep_ready);
  assign short_now = (prep_busy_q && root.prep_ready) ? prep_short_q : prepared_short_q;
  assign stream_pairs = short_now ? CheckCountW'(FftShort / 2) : CheckCountW'(FftLong / 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_left_q   <= '0;
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= expect_valid_q >> 1;
      if (start_left_q != '0) start_left_q <= start_left_q - 1'b1;
      if (root.start) begin
        start_left_q <= stream_pairs - 1'b1;
        for (int t = 0; t < FftLong / 2; t++) begin
          if (t < int'(stream_pairs)) expect_valid_q[RootGenLat-1+t] <= 1'b1;
        end
      end
    end
  end

  // handshake
  assert property (@(posedge clk) !rst_n |-> !root.prep_ready)
  else $error("prep taken during reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      root.prep_valid && !root.prep_ready |=> root.prep_valid && $stable(
      root.prep_root
  ) && $stable(
      root.prep_short
  ))
  else $error("prep request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) prep_cycles_q < CheckCountW'(PrepLimit))
  else $error("root preparation took %0d cycles", prep_cycles_q);

  // streams
  assert property (@(posedge clk) disable iff (!rst_n) root.start |-> prepared_now)
  else $error("start before any root was prepared");

  assert property (@(posedge clk) disable iff (!rst_n) root.start |-> start_left_q == '0)
  else $error("start while the previous stream still has pairs to start");

  assert property (@(posedge clk) disable iff (!rst_n) root.bin_valid == expect_valid_q[0])
  else $error("bin_valid outside the stream window");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(root.bin_valid))
  else $error("bin_valid unknown");

endmodule

bind ykp_rootgen ykp_rootgen_chk u_chk (.*);
