module ykp_fe_skip
  import ykp_pkg::*;
#(
    parameter int unsigned SampleCountW = 21
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     cell_abort,
    // occasion not captured, with the armed settings at its start marker
    input  logic                     skip,
    input  slot_t                    skip_slot,
    input  logic  [SampleCountW-1:0] skip_first,
    input  logic                     skip_short,
    input  logic                     skip_two,
    // incomplete events, one per occasion
    output logic                     evt_valid,
    output slot_t                    evt_slot,
    input  logic                     evt_pop
);

  localparam int unsigned Entries = 2;

  // first filtered sample to the last sample a capture needs
  localparam logic [SampleCountW-1:0] SpanLongOne = 21'd25080;
  localparam logic [SampleCountW-1:0] SpanLongTwo = 21'd49656;
  localparam logic [SampleCountW-1:0] SpanShort = 21'd4288;
  localparam logic [SampleCountW-1:0] DeadlineMargin = 21'd30720;
  localparam logic [6:0] RateStep = 7'd48;
  localparam logic [6:0] RateModulo = 7'd125;

  logic [Entries-1:0] timing_q;
  logic [Entries-1:0] pend_q;
  slot_t [Entries-1:0] slot_q;
  logic [Entries-1:0][SampleCountW-1:0] first_q;
  logic [Entries-1:0] short_q;
  logic [Entries-1:0] two_q;
  logic [Entries-1:0][SampleCountW-1:0] end_q;
  logic [Entries-1:0][SampleCountW-1:0] deadline_q;
  logic [Entries-1:0][SampleCountW-1:0] elapsed_q;
  logic [Entries-1:0][6:0] rate_q;

  logic [Entries-1:0] busy;
  logic [Entries-1:0] load;
  logic load_now;
  logic pend_now_q;
  slot_t slot_now_q;
  logic pop_now;
  logic [Entries-1:0] expire;
  logic [Entries-1:0] pop;

  assign busy = timing_q | pend_q;
  assign load[0] = skip && !busy[0];
  assign load[1] = skip && busy[0] && !busy[1];
  // With both entries in use, which needs a capture held open by a large sample offset, a
  // further occasion is reported at once.
  assign load_now = skip && (&busy);

  // The deadline registers settle two cycles after a load, before the first sample tick, so the
  // compare waits for a non-zero count.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      expire[i] = timing_q[i] &&
          (cell_abort || (elapsed_q[i] != '0 && elapsed_q[i] == deadline_q[i]));
    end
  end

  // events, lower entry first
  assign evt_valid = (|pend_q) || pend_now_q;
  assign evt_slot = pend_q[0] ? slot_q[0] : (pend_q[1] ? slot_q[1] : slot_now_q);
  assign pop[0] = evt_pop && pend_q[0];
  assign pop[1] = evt_pop && !pend_q[0] && pend_q[1];
  assign pop_now = evt_pop && !(|pend_q) && pend_now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_q <= '0;
      pend_q <= '0;
      pend_now_q <= 1'b0;
    end else begin
      if (load_now) begin
        pend_now_q <= 1'b1;
      end else if (pop_now) begin
        pend_now_q <= 1'b0;
      end
      for (int i = 0; i < Entries; i++) begin
        if (load[i]) begin
          timing_q[i] <= 1'b1;
        end else if (expire[i]) begin
          timing_q[i] <= 1'b0;
        end
        if (expire[i]) begin
          pend_q[i] <= 1'b1;
        end else if (pop[i]) begin
          pend_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_now) begin
      slot_now_q <= skip_slot;
    end
  end

  // nominal sample count from the start marker
  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (load[i]) begin
        slot_q[i] <= skip_slot;
        first_q[i] <= skip_first;
        short_q[i] <= skip_short;
        two_q[i] <= skip_two;
        elapsed_q[i] <= '0;
        rate_q[i] <= '0;
      end else if ({1'b0, rate_q[i]} + {1'b0, RateStep} >= {1'b0, RateModulo}) begin
        rate_q[i] <= rate_q[i] + RateStep - RateModulo;
        elapsed_q[i] <= elapsed_q[i] + 1'b1;
      end else begin
        rate_q[i] <= rate_q[i] + RateStep;
      end
      end_q[i] <= first_q[i] + (short_q[i] ? SpanShort : (two_q[i] ? SpanLongTwo : SpanLongOne));
      deadline_q[i] <= end_q[i] + DeadlineMargin;
    end
  end

endmodule
