module ykp_fe_lane
  import ykp_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   tvalid,
    input  logic  [     CplxW-1:0] tdata,
    input  logic  [    TuserW-1:0] tuser,
    output logic                   lane_error,
    output logic                   beat_valid,
    output logic                   beat_ctx,
    output logic                   beat_marker,
    input  logic                   feed,
    input  logic                   feed_first,
    input  logic  [    PhaseW-1:0] feed_freq,
    input  logic                   feed_short,
    input  logic  [           1:0] keep,
    input  logic                   flush,
    input  logic                   cap_short,
    input  logic                   cap_two_reps,
    output logic                   mix_valid,
    output logic                   mix_ctx,
    output logic                   mix_first,
    output logic                   mix_short,
    output cplx_t                  mix_data,
    input  logic                   dec_valid,
    input  logic                   dec_ctx,
    input  logic                   dec_first,
    input  cplx_t                  dec_data,
    output logic                   wr_valid,
    output logic                   wr_rep,
    output logic                   wr_bank,
    output logic  [ BankAddrW-1:0] wr_addr,
    output logic  [     WordW-1:0] wr_data,
    output logic                   wr_last,
    output logic  [   SampleW-2:0] wr_peak,
    output logic  [EnergyLenW-1:0] wr_energy_len,
    input  logic                   wr_pop
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned PeakW = SampleW - 1;
  localparam int unsigned IndexW = 12;
  localparam int unsigned KeptW = 11;
  localparam int unsigned WrQueueDepth = 4;
  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned EnergyW = 42;
  localparam int unsigned EnergyDelay = 5;
  localparam int unsigned EnergyLowW = 21;
  localparam int unsigned EnergyHighW = EnergyW - EnergyLowW;
  localparam int unsigned SquareHighW = SquareW - 1 - EnergyLowW;
  localparam logic [IndexW-1:0] SkipLong = 12'd22;
  localparam logic [IndexW-1:0] SkipShort = 12'd13;
  localparam logic [CellW-1:0] LaneCell = CellW'(Lane / 2);
  localparam logic LaneAntHigh = 1'((Lane % 2) != 0);

  // input register and lane map check
  logic  beat_valid_q;
  logic  beat_ctx_q;
  logic  beat_marker_q;
  cplx_t beat_data_q;
  logic  lane_error_q;
  logic  map_ok;

  assign map_ok = (tuser[2] == LaneCell) && (tuser[1] == LaneAntHigh);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      lane_error_q <= 1'b0;
    end else begin
      beat_valid_q <= tvalid && map_ok;
      lane_error_q <= tvalid && !map_ok;
    end
  end

  always_ff @(posedge clk) begin
    beat_ctx_q <= tuser[0];
    beat_marker_q <= tuser[3];
    beat_data_q <= tdata;
  end

  assign beat_valid = beat_valid_q;
  assign beat_ctx = beat_ctx_q;
  assign beat_marker = beat_marker_q;
  assign lane_error = lane_error_q;

  // samples taken by the filter
  logic feed_valid_q;
  logic feed_ctx_q;
  logic feed_first_q;
  logic feed_short_q;
  logic [PhaseW-1:0] feed_freq_q;
  cplx_t feed_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_valid_q <= 1'b0;
    end else begin
      feed_valid_q <= beat_valid_q && feed;
    end
  end

  always_ff @(posedge clk) begin
    feed_ctx_q   <= beat_ctx_q;
    feed_first_q <= feed_first;
    feed_short_q <= feed_short;
    feed_freq_q  <= feed_freq;
    feed_data_q  <= beat_data_q;
  end

  // mixer; the decimator is shared by the cell's two lanes
  ykp_nco u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid_q),
      .in_ctx   (feed_ctx_q),
      .in_first (feed_first_q),
      .in_short (feed_short_q),
      .in_freq  (feed_freq_q),
      .in_data  (feed_data_q),
      .out_valid(mix_valid),
      .out_ctx  (mix_ctx),
      .out_first(mix_first),
      .out_short(mix_short),
      .out_data (mix_data)
  );

  // output index per context; the first outputs only fill the filters
  logic [Contexts-1:0] out_active_q;
  logic [IndexW-1:0] out_index_q[Contexts];
  logic [IndexW-1:0] skip;
  logic [IndexW-1:0] stop;
  logic [IndexW-1:0] index;
  logic [IndexW-1:0] kept_index;
  logic active_now;
  logic kept;
  logic kept_last;

  assign skip = cap_short ? SkipShort : SkipLong;
  assign stop = cap_short ? (SkipShort + IndexW'(FftShort)) :
      cap_two_reps ? (SkipLong + IndexW'(2 * FftLong)) : (SkipLong + IndexW'(FftLong));
  assign index = dec_first ? '0 : out_index_q[dec_ctx];
  assign active_now = (dec_first || out_active_q[dec_ctx]) && keep[dec_ctx] && !flush;
  assign kept = dec_valid && active_now && (index >= skip) && (index < stop);
  assign kept_index = index - skip;
  assign kept_last = (index == stop - 1'b1);

  // at most two repetitions of 1,024 are kept
  logic unused_index_msb;
  assign unused_index_msb = kept_index[IndexW-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_active_q <= '0;
      for (int c = 0; c < Contexts; c++) begin
        out_index_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (flush || !keep[c]) begin
          out_active_q[c] <= 1'b0;
        end
      end
      if (dec_valid) begin
        out_index_q[dec_ctx]  <= index + 1'b1;
        out_active_q[dec_ctx] <= active_now && !(kept && kept_last);
      end
    end
  end

  // kept samples
  logic kept_valid_q;
  logic kept_ctx_q;
  logic [KeptW-1:0] kept_index_q;
  cplx_t kept_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid_q <= 1'b0;
    end else begin
      kept_valid_q <= kept;
    end
  end

  always_ff @(posedge clk) begin
    kept_ctx_q   <= dec_ctx;
    kept_index_q <= kept_index[KeptW-1:0];
    kept_data_q  <= dec_data;
  end

  // block energy
  // One multiplier squares I in the cycle of a kept sample and Q in the next, and each square
  // is added in its own cycle. Kept samples come at least two cycles apart, because the final
  // stage needs more than that per output.
  typedef struct packed {
    logic valid;
    logic start;
    logic ctx;
    logic [KeptW-1:0] index;
    cplx_t data;
  } kept_t;

  kept_t delay_q[EnergyDelay];
  logic kept_start;
  logic signed [SampleW-1:0] square_q_q;
  logic signed [SampleW-1:0] square_operand;
  logic signed [SquareW-1:0] square;
  logic unused_square_sign;

  assign kept_start = cap_short ? (kept_index_q[7:0] == '0) : (kept_index_q[PointW-1:0] == '0);
  assign square_operand = delay_q[0].valid ? square_q_q : kept_data_q.i;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int d = 0; d < EnergyDelay; d++) begin
        delay_q[d].valid <= 1'b0;
      end
    end else begin
      delay_q[0].valid <= kept_valid_q;
      for (int d = 1; d < EnergyDelay; d++) begin
        delay_q[d].valid <= delay_q[d-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_q[0].start <= kept_start;
    delay_q[0].ctx   <= kept_ctx_q;
    delay_q[0].index <= kept_index_q;
    delay_q[0].data  <= kept_data_q;
    for (int d = 1; d < EnergyDelay; d++) begin
      delay_q[d].start <= delay_q[d-1].start;
      delay_q[d].ctx   <= delay_q[d-1].ctx;
      delay_q[d].index <= delay_q[d-1].index;
      delay_q[d].data  <= delay_q[d-1].data;
    end
    square_q_q <= kept_data_q.q;
  end

  ykp_fe_mult #(
      .AW(SampleW),
      .BW(SampleW)
  ) u_square (
      .clk    (clk),
      .a      (square_operand),
      .b      (square_operand),
      .product(square)
  );

  // squares are never negative; I squared arrives with delay stage 1, Q squared with stage 2
  // The accumulator is split in two halves to keep the adders short. The low half takes each
  // square in its own stage and the high half takes the upper bits and the carry one stage
  // later, so the total of a sample is formed in stage 3.
  logic [EnergyLowW-1:0] energy_low_q[Contexts];
  logic [EnergyHighW-1:0] energy_high_q[Contexts];
  logic [SquareHighW-1:0] square_high_i_q;
  logic [SquareHighW-1:0] square_high_q_q;
  logic carry_i_q;
  logic carry_q_q;
  logic [EnergyW-1:0] energy_total_q;
  logic [EnergyLowW-1:0] low_base;
  logic [EnergyHighW-1:0] high_base;
  logic [EnergyHighW-1:0] high_final;
  logic [SquareW-2:0] square_value;

  assign unused_square_sign = square[SquareW-1];
  assign square_value = square[SquareW-2:0];
  assign low_base = delay_q[1].start ? '0 : energy_low_q[delay_q[1].ctx];
  assign high_base = delay_q[2].start ? '0 : energy_high_q[delay_q[2].ctx];
  assign high_final = energy_high_q[delay_q[3].ctx] + EnergyHighW'(square_high_q_q) +
      EnergyHighW'(carry_q_q);

  always_ff @(posedge clk) begin
    if (delay_q[1].valid) begin
      {carry_i_q, energy_low_q[delay_q[1].ctx]} <= {1'b0, low_base} +
          {1'b0, square_value[EnergyLowW-1:0]};
    end else if (delay_q[2].valid) begin
      {carry_q_q, energy_low_q[delay_q[2].ctx]} <= {1'b0, energy_low_q[delay_q[2].ctx]} +
          {1'b0, square_value[EnergyLowW-1:0]};
    end
    if (delay_q[2].valid) begin
      energy_high_q[delay_q[2].ctx] <= high_base + EnergyHighW'(square_high_i_q) +
          EnergyHighW'(carry_i_q);
    end else if (delay_q[3].valid) begin
      energy_high_q[delay_q[3].ctx] <= high_final;
    end
    square_high_i_q <= square_value[SquareW-2:EnergyLowW];
    square_high_q_q <= square_value[SquareW-2:EnergyLowW];
    energy_total_q  <= {high_final, energy_low_q[delay_q[3].ctx]};
  end

  function automatic logic [EnergyLenW-1:0] bit_length(input logic [EnergyW-1:0] value);
    logic [EnergyLenW-1:0] length;
    length = '0;
    for (int b = 0; b < EnergyW; b++) begin
      if (value[b]) begin
        length = EnergyLenW'(b + 1);
      end
    end
    return length;
  endfunction

  // pairing into words and block peak
  function automatic logic [PeakW-1:0] magnitude(input cplx_t value);
    logic [PeakW-1:0] mag_i;
    logic [PeakW-1:0] mag_q;
    mag_i = value.i[SampleW-1] ? ~value.i[PeakW-1:0] : value.i[PeakW-1:0];
    mag_q = value.q[SampleW-1] ? ~value.q[PeakW-1:0] : value.q[PeakW-1:0];
    return (mag_i > mag_q) ? mag_i : mag_q;
  endfunction

  kept_t late;
  cplx_t even_q[Contexts];
  logic [PeakW-1:0] peak_q[Contexts];
  logic [PointW-1:0] position;
  logic [PeakW-1:0] sample_mag;
  logic [PeakW-1:0] peak_next;
  logic late_valid;
  logic push;
  logic wr_rep_in;
  logic [BankAddrW-1:0] wr_addr_in;
  logic wr_last_in;

  assign late = delay_q[EnergyDelay-1];
  assign late_valid = late.valid && !flush;
  assign position = cap_short ? {2'b00, late.index[7:0]} : late.index[PointW-1:0];
  assign sample_mag = magnitude(late.data);
  assign peak_next = late.start || (sample_mag > peak_q[late.ctx]) ? sample_mag : peak_q[late.ctx];
  assign push = late_valid && position[0];
  assign wr_rep_in = !cap_short && late.index[KeptW-1];
  assign wr_addr_in = {LaneAntHigh, position[PointW-1:1]};
  assign wr_last_in = cap_short ? (position == PointW'(FftShort - 1)) :
      (position == PointW'(FftLong - 1));

  always_ff @(posedge clk) begin
    if (late_valid) begin
      peak_q[late.ctx] <= peak_next;
      if (!position[0]) begin
        even_q[late.ctx] <= late.data;
      end
    end
  end

  // write queue
  typedef struct packed {
    logic rep;
    logic bank;
    logic [BankAddrW-1:0] addr;
    logic [WordW-1:0] data;
    logic last;
    logic [PeakW-1:0] peak;
    logic [EnergyLenW-1:0] energy_len;
  } wr_entry_t;

  wr_entry_t wr_in;
  wr_entry_t wr_head;
  logic wr_empty;
  logic unused_wr_full;

  assign wr_in = '{
          rep: wr_rep_in,
          bank: late.ctx,
          addr: wr_addr_in,
          data: {late.data, even_q[late.ctx]},
          last: wr_last_in,
          peak: peak_next,
          energy_len: bit_length(energy_total_q)
      };

  ykp_fe_fifo #(
      .Width($bits(wr_entry_t)),
      .Depth(WrQueueDepth)
  ) u_wr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .push     (push),
      .push_data(wr_in),
      .pop      (wr_pop),
      .pop_data (wr_head),
      .empty    (wr_empty),
      .full     (unused_wr_full)
  );

  assign wr_valid = !wr_empty && !flush;
  assign wr_rep = wr_head.rep;
  assign wr_bank = wr_head.bank;
  assign wr_addr = wr_head.addr;
  assign wr_data = wr_head.data;
  assign wr_last = wr_head.last;
  assign wr_peak = wr_head.peak;
  assign wr_energy_len = wr_head.energy_len;

endmodule
