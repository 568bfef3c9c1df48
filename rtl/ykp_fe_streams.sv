module ykp_fe_streams
  import ykp_pkg::*;
#(
    parameter int unsigned SampleCountW = 21
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic [            1:0]             beat_valid,
    input  logic [            1:0]             beat_ctx,
    input  logic [            1:0]             beat_marker,
    input  logic                               cell_abort,
    // armed occasion
    input  logic                               armed_next,
    input  logic [           20:0]             armed_first,
    input  logic                               armed_first_zero,
    input  logic [     PhaseW-1:0]             armed_freq,
    input  logic                               armed_short,
    input  logic                               armed_two,
    // capture in progress
    input  logic                               start_capture,
    input  logic                               cap_active,
    input  logic                               cap_fresh,
    input  logic [NumAntennas-1:0]             cap_started,
    input  logic [           20:0]             cap_first,
    input  logic [     PhaseW-1:0]             cap_freq,
    input  logic                               cap_short,
    input  logic                               cap_two,
    input  logic                               close,
    input  logic [NumAntennas-1:0]             final_written,
    // stream status
    output logic                               marker0,
    output logic [NumAntennas-1:0]             start_from_capture,
    output logic [NumAntennas-1:0]             same_cycle,
    output logic [NumAntennas-1:0]             confirm,
    output logic                               skew_error,
    // beats taken by the lanes
    output logic [            1:0]             feed,
    output logic [            1:0]             feed_first,
    output logic [            1:0][PhaseW-1:0] feed_freq,
    output logic [            1:0]             feed_short,
    output logic [            1:0][       1:0] keep
);

  localparam int unsigned Streams = NumAntennas;
  localparam int unsigned SkewW = 7;
  localparam logic [SkewW-1:0] MaxSkew = 7'd64;

  // first filtered sample to the last sample a capture needs
  localparam logic [SampleCountW-1:0] SpanLongOne = 21'd25080;
  localparam logic [SampleCountW-1:0] SpanLongTwo = 21'd49656;
  localparam logic [SampleCountW-1:0] SpanShort = 21'd4288;

  typedef enum logic [1:0] {
    StreamIdle = 2'd0,
    StreamPre  = 2'd1,
    StreamRun  = 2'd2
  } stream_state_e;

  // beats per antenna
  logic [Streams-1:0] beat;
  logic [Streams-1:0] mark;

  always_comb begin
    for (int a = 0; a < Streams; a++) begin
      beat[a] = beat_valid[a/2] && (beat_ctx[a/2] == 1'(a % 2));
      mark[a] = beat[a] && beat_marker[a/2];
    end
  end

  assign marker0 = mark[0];

  // stream skew tracking against antenna 0
  logic [SkewW-1:0] since0_q[Streams];
  logic [Streams-1:0] matched_q;
  logic [Streams-1:0] early_q;
  logic [SkewW-1:0] early_count_q[Streams];
  logic [Streams-1:0] late_ok;
  logic [Streams-1:0] early_new;
  logic [Streams-1:0] early_match;
  logic [Streams-1:0] early_timeout;
  logic [SkewW-1:0] early_count_next[Streams];

  always_comb begin
    skew_error = 1'b0;
    for (int a = 0; a < Streams; a++) begin
      early_count_next[a] = early_count_q[a] + SkewW'(beat[a]);
      if (a == 0) begin
        late_ok[a] = 1'b0;
        same_cycle[a] = 1'b0;
        early_new[a] = 1'b0;
        early_match[a] = 1'b0;
        early_timeout[a] = 1'b0;
      end else begin
        same_cycle[a] = mark[a] && marker0;
        late_ok[a] = mark[a] && !marker0 && !matched_q[a] && (since0_q[a] < MaxSkew);
        early_new[a] = mark[a] && !marker0 && !late_ok[a];
        early_timeout[a] = early_q[a] && !early_new[a] && (early_count_next[a] > MaxSkew);
        early_match[a] = marker0 && early_q[a] && !early_timeout[a];
        skew_error = skew_error || early_timeout[a] || (early_new[a] && early_q[a]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      matched_q <= '0;
      early_q   <= '0;
      for (int a = 0; a < Streams; a++) begin
        since0_q[a] <= '1;
        early_count_q[a] <= '0;
      end
    end else begin
      for (int a = 1; a < Streams; a++) begin
        if (marker0) begin
          since0_q[a]  <= '0;
          matched_q[a] <= early_match[a] || same_cycle[a];
        end else begin
          if (beat[a] && !(&since0_q[a])) begin
            since0_q[a] <= since0_q[a] + 1'b1;
          end
          matched_q[a] <= matched_q[a] || late_ok[a];
        end
        if (early_new[a]) begin
          early_q[a] <= 1'b1;
          early_count_q[a] <= '0;
        end else if (early_timeout[a] || early_match[a]) begin
          early_q[a] <= 1'b0;
        end else if (early_q[a]) begin
          early_count_q[a] <= early_count_next[a];
        end
      end
    end
  end

  // stream contexts
  stream_state_e stream_q[Streams];
  logic [Streams-1:0] confirmed_q;
  logic [SampleCountW-1:0] count_q[Streams];
  logic [SampleCountW-1:0] first_q[Streams];
  logic [SampleCountW-1:0] last_q[Streams];
  logic [PhaseW-1:0] freq_q[Streams];
  logic [Streams-1:0] short_q;
  logic [Streams-1:0] two_q;
  logic [Streams-1:0] keep_q;

  logic [Streams-1:0] start_from_armed;
  logic [Streams-1:0] start_tentative;
  logic [Streams-1:0] starting;
  logic [Streams-1:0] cancel;
  logic [Streams-1:0] stream_feed;
  logic [Streams-1:0] stream_first;
  logic [PhaseW-1:0] stream_freq[Streams];
  logic [Streams-1:0] stream_short;

  always_comb begin
    for (int a = 0; a < Streams; a++) begin
      logic idle;
      logic free;
      idle = (stream_q[a] == StreamIdle);
      // A context whose last input has passed still owns the lane output until its final word
      // is written, so it must not start again before then.
      free = idle && !keep_q[a];
      if (a == 0) begin
        start_from_armed[a] = start_capture;
        start_from_capture[a] = 1'b0;
        start_tentative[a] = 1'b0;
      end else begin
        start_from_armed[a] = same_cycle[a] && start_capture && free;
        start_from_capture[a] = late_ok[a] && cap_active && cap_fresh && !cap_started[a] && free;
        start_tentative[a] = early_new[a] && armed_next && !cell_abort && free;
      end
      starting[a] = start_from_armed[a] || start_from_capture[a] || start_tentative[a];

      // tentative streams are confirmed by the antenna-0 marker that starts the capture
      confirm[a] = !idle && !confirmed_q[a] && start_capture && early_match[a];
      cancel[a] = !idle && (cell_abort ||
                            (confirmed_q[a] && close) ||
                            (!confirmed_q[a] && (early_timeout[a] ||
                                                 (marker0 && !confirm[a]))));
    end
  end

  // first filtered sample: a starting stream is at position 0, the others compare their count
  logic cap_first_zero;

  assign cap_first_zero = (cap_first == '0);

  always_comb begin
    for (int a = 0; a < Streams; a++) begin
      logic at_first;
      at_first = (stream_q[a] == StreamPre) && !cancel[a] && (count_q[a] == first_q[a]);
      stream_freq[a] = start_from_capture[a] ? cap_freq : (starting[a] ? armed_freq : freq_q[a]);
      stream_short[a] = start_from_capture[a] ? cap_short :
          (starting[a] ? armed_short : short_q[a]);
      stream_first[a] = beat[a] && ((starting[a] && (start_from_capture[a] ? cap_first_zero :
                                                     armed_first_zero)) || at_first);
      stream_feed[a] = stream_first[a] || (beat[a] && stream_q[a] == StreamRun && !cancel[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      confirmed_q <= '0;
      keep_q <= '0;
      for (int a = 0; a < Streams; a++) begin
        stream_q[a] <= StreamIdle;
        count_q[a]  <= '0;
      end
    end else begin
      for (int a = 0; a < Streams; a++) begin
        if (starting[a]) begin
          stream_q[a] <= stream_first[a] ? StreamRun : StreamPre;
          confirmed_q[a] <= !start_tentative[a];
          count_q[a] <= SampleCountW'(1);
          keep_q[a] <= 1'b1;
        end else if (cancel[a]) begin
          stream_q[a] <= StreamIdle;
          confirmed_q[a] <= 1'b0;
          keep_q[a] <= 1'b0;
        end else begin
          if (confirm[a]) begin
            confirmed_q[a] <= 1'b1;
          end
          if (beat[a] && stream_q[a] != StreamIdle) begin
            count_q[a] <= count_q[a] + 1'b1;
            if (stream_first[a]) begin
              stream_q[a] <= StreamRun;
            end else if (stream_q[a] == StreamRun && count_q[a] == last_q[a]) begin
              stream_q[a] <= StreamIdle;
            end
          end
          if (final_written[a] || (close && !confirm[a] && confirmed_q[a])) begin
            keep_q[a] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < Streams; a++) begin
      if (starting[a]) begin
        first_q[a] <= start_from_capture[a] ? cap_first : armed_first;
        freq_q[a]  <= stream_freq[a];
        short_q[a] <= stream_short[a];
        two_q[a]   <= start_from_capture[a] ? cap_two : armed_two;
      end
      last_q[a] <= first_q[a] + (short_q[a] ? SpanShort : (two_q[a] ? SpanLongTwo : SpanLongOne));
    end
  end

  // per-lane view of the streams
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [1:0] a;
      a = {1'(k), beat_ctx[k]};
      feed[k] = stream_feed[a];
      feed_first[k] = stream_first[a];
      feed_freq[k] = stream_freq[a];
      feed_short[k] = stream_short[a];
      keep[k] = keep_q[2*k+:2];
    end
  end
endmodule
