module ykp_fft
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_fft_job_if.fft job,
    ykp_fft_done_if.fft done,
    ykp_half_if.fft half,
    ykp_smem_port_if.master port0,
    ykp_smem_port_if.master port1,
    ykp_fft_stat_if.fft stat
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned ContextDepth = 4;
  localparam int unsigned OpenMax = 2;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned OpenW = $clog2(OpenMax + 1);
  localparam int unsigned ShiftW = 5;
  localparam int unsigned PeakW = 15;
  localparam int unsigned HalvingW = 4;
  localparam int unsigned ExcessW = EnergyLenW + 2;
  localparam int unsigned NormTarget = 14;
  localparam int unsigned EnergyTarget = 22;
  localparam int unsigned LongLog2 = 10;
  localparam int unsigned ShortLog2 = 8;
  localparam int unsigned ReadLat = SmemRdLat + 1;
  localparam int unsigned LongHalfWords = FftLong / 2;
  localparam int unsigned ShortHalfWords = FftShort / 2;
  localparam int unsigned LongEdge = (NzcLong - 1) / 2;
  localparam int unsigned ShortEdge = (NzcShort - 1) / 2;

  typedef struct packed {
    logic dropped;
    fft_done_t record;
  } result_t;

  typedef struct packed {
    cell_t cell_id;
    slot_t slot;
    half_t half;
    logic  rep;
    ant_t  antenna;
    logic  short_seq;
  } context_t;

  typedef struct packed {
    cell_t cell_id;
    slot_t slot;
    half_t half;
    logic  rep;
    logic  short_seq;
  } active_t;

  typedef enum logic [1:0] {
    SeqIdle = 2'd0,
    SeqWait = 2'd1,
    SeqRead = 2'd2
  } seq_e;

  // 14 minus the bit length of the peak, which leaves the largest component
  // at most 2^14
  function automatic logic signed [ShiftW-1:0] norm_shift(input logic [PeakW-1:0] peak);
    logic [ShiftW-1:0] length;
    length = '0;
    for (int b = 0; b < PeakW; b++) begin
      if (peak[b]) length = ShiftW'(b + 1);
    end
    norm_shift = ShiftW'(NormTarget) - length;
  endfunction

  // halving stages from the energy length of the normalized block, so that
  // the mean square of an output component falls in [2^20, 2^22)
  function automatic logic [HalvingW-1:0] halvings(input logic [EnergyLenW-1:0] length,
                                                   input logic signed [ShiftW-1:0] shift,
                                                   input logic short_seq);
    logic signed [ExcessW-1:0] excess;
    logic [ExcessW-2:0] quotient;
    logic [HalvingW-1:0] limit;
    excess = $signed({2'b00, length}) + ExcessW'(shift) + ExcessW'(shift) - ExcessW'(EnergyTarget);
    quotient = excess[ExcessW-1:1];
    limit = short_seq ? HalvingW'(ShortLog2) : HalvingW'(LongLog2);
    if (excess < 0) return '0;
    if (quotient > (ExcessW - 1)'(limit)) return limit;
    return HalvingW'(quotient);
  endfunction

  // job queues and selection
  logic [NumCells-1:0] job_push;
  logic start_job;
  fft_job_t start_entry;
  logic drop_job;
  fft_job_t drop_entry;
  logic complete_now;
  logic [OpenW-1:0] open_jobs;
  logic done_pop;
  result_t done_head;

  // read side
  seq_e seq_q;
  active_t job_q;
  logic signed [NumAntennas-1:0][ShiftW-1:0] shifts_q;
  logic [NumAntennas-1:0][EnergyLenW-1:0] lengths_q;
  ant_t antenna_q;
  logic [WordAddrW-1:0] word_q;
  logic phase_q;
  logic [NumBanks-1:0] pending_q;
  logic can_start;
  logic read_req;
  logic read_last;
  logic [WordAddrW-1:0] last_word;
  logic signed [ShiftW-1:0] feed_shift_q;
  logic [HalvingW-1:0] feed_halvings_q;
  logic [ReadLat-1:0] rd_valid_q;
  logic [ReadLat-1:0] rd_first_q;
  logic [ReadLat-1:0] rd_bank_q;
  logic [WordW-1:0] sample_word_q;
  logic sample_valid_q;
  logic sample_first_q;
  logic sample_high_q;

  // core
  logic core_in_valid;
  logic core_in_first;
  cplx_t core_in_data;
  logic long_idle;
  logic core_out_valid;
  logic core_out_first;
  logic [PointW-1:0] core_out_bin;
  cplx_t core_out_data;
  exp_t core_out_exponent;
  logic core_out_saturated;
  logic [NumCells-1:0] sat_q;

  // write side
  logic ctx_push;
  logic ctx_pop;
  context_t ctx_in;
  context_t ctx_head;
  logic ctx_empty;
  logic ctx_full;
  context_t wctx_q;
  context_t wctx;
  logic odd_q;
  logic is_high;
  cplx_t low_q;
  logic [WordAddrW-1:0] bin_q;
  logic keep_low;
  logic keep_high;
  logic write_req;
  logic write_last;
  logic [NumAntennas-1:0][ExpW-1:0] exps_q;
  logic [NumAntennas-1:0][ExpW-1:0] exps;
  logic complete_q;
  result_t record_q;
  logic done_empty;
  logic done_full;

  // port registers, one per bank
  logic [NumBanks-1:0] port_en_q;
  logic [NumBanks-1:0] port_we_q;
  cell_t [NumBanks-1:0] port_cell_q;
  half_t [NumBanks-1:0] port_half_q;
  logic [NumBanks-1:0][BankAddrW-1:0] port_addr_q;
  logic [NumBanks-1:0][WordW-1:0] port_wdata_q;

  assign job_push = job.valid & job.ready;
  assign done_pop = done.valid && done.ready;

  ykp_fft_queue #(
      .QueueDepth (QueueDepth),
      .OpenMax    (OpenMax),
      .RecordDepth(DoneDepth)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (job_push),
      .push_job     (job.job),
      .room         (job.ready),
      .cell_abort   (job.cell_abort),
      .corr_busy    (done.corr_busy),
      .idle         (seq_q == SeqIdle),
      .complete_now (complete_now),
      .done_pop     (done_pop),
      .done_pop_drop(done_head.dropped),
      .start        (start_job),
      .start_job    (start_entry),
      .drop         (drop_job),
      .drop_job     (drop_entry),
      .open_jobs    (open_jobs)
  );

  // read sequencer: one word every second cycle, one antenna after another
  assign last_word = job_q.short_seq ? WordAddrW'(ShortHalfWords - 1)
                                     : WordAddrW'(LongHalfWords - 1);
  assign can_start = !pending_q[antenna_q[0]] && (long_idle || !job_q.short_seq) && !ctx_full;
  assign read_req = (seq_q == SeqRead) && !phase_q;
  assign read_last = read_req && (word_q == last_word);
  assign ctx_push = (seq_q == SeqWait) && can_start;
  assign ctx_in = '{
          cell_id: job_q.cell_id,
          slot: job_q.slot,
          half: job_q.half,
          rep: job_q.rep,
          antenna: antenna_q,
          short_seq: job_q.short_seq
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SeqIdle;
      antenna_q <= '0;
      word_q <= '0;
      phase_q <= 1'b0;
    end else begin
      unique case (seq_q)
        SeqIdle: begin
          if (start_job) begin
            seq_q <= SeqWait;
            antenna_q <= '0;
          end
        end
        SeqWait: begin
          if (can_start) begin
            seq_q   <= SeqRead;
            word_q  <= '0;
            phase_q <= 1'b0;
          end
        end
        SeqRead: begin
          phase_q <= !phase_q;
          if (read_req) word_q <= word_q + 1'b1;
          if (read_last) begin
            antenna_q <= antenna_q + 1'b1;
            seq_q <= (antenna_q == ant_t'(NumAntennas - 1)) ? SeqIdle : SeqWait;
          end
        end
        default: seq_q <= SeqIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_job) begin
      job_q <= '{
          cell_id: start_entry.cell_id,
          slot: start_entry.slot,
          half: start_entry.half,
          rep: start_entry.rep,
          short_seq: start_entry.short_seq
      };
      for (int a = 0; a < NumAntennas; a++) begin
        shifts_q[a]  <= norm_shift(start_entry.peak[a][PeakW-1:0]);
        lengths_q[a] <= start_entry.energy_len[a];
      end
    end
    if (ctx_push) feed_shift_q <= shifts_q[antenna_q];
    if (ctx_push)
      feed_halvings_q <= halvings(lengths_q[antenna_q], shifts_q[antenna_q], job_q.short_seq);
  end

  // a bank is written until the last spectrum word of its antenna
  always_ff @(posedge clk) begin
    if (!rst_n) pending_q <= '0;
    else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (ctx_push && antenna_q[0] == b[0]) pending_q[b] <= 1'b1;
        else if (write_last && wctx.antenna[0] == b[0]) pending_q[b] <= 1'b0;
      end
    end
  end

  // read data arrives one port register and two memory cycles on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
      rd_first_q <= '0;
      sample_valid_q <= 1'b0;
      sample_first_q <= 1'b0;
      sample_high_q <= 1'b0;
    end else begin
      rd_valid_q <= {rd_valid_q[ReadLat-2:0], read_req};
      rd_first_q <= {rd_first_q[ReadLat-2:0], read_req && (word_q == '0)};
      sample_valid_q <= rd_valid_q[ReadLat-1];
      sample_first_q <= rd_first_q[ReadLat-1];
      sample_high_q <= sample_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    rd_bank_q <= {rd_bank_q[ReadLat-2:0], antenna_q[0]};
    if (rd_valid_q[ReadLat-1]) sample_word_q <= rd_bank_q[ReadLat-1] ? port1.rdata : port0.rdata;
  end

  assign core_in_valid = sample_valid_q || sample_high_q;
  assign core_in_first = sample_valid_q && sample_first_q;
  assign core_in_data  = sample_valid_q ? sample_word_q[CplxW-1:0] : sample_word_q[WordW-1:CplxW];

  ykp_fft_core u_core (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(core_in_valid),
      .in_first(core_in_first),
      .in_short(job_q.short_seq),
      .in_shift(feed_shift_q),
      .in_halvings(feed_halvings_q),
      .in_data(core_in_data),
      .long_idle(long_idle),
      .out_valid(core_out_valid),
      .out_first(core_out_first),
      .out_bin(core_out_bin),
      .out_data(core_out_data),
      .out_exponent(core_out_exponent),
      .out_saturated(core_out_saturated)
  );

  // antenna context from read to write side
  assign ctx_pop = core_out_valid && core_out_first;

  ykp_fft_fifo #(
      .Depth(ContextDepth),
      .Width($bits(context_t))
  ) u_context (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ctx_push),
      .wdata(ctx_in),
      .pop  (ctx_pop),
      .rdata(ctx_head),
      .empty(ctx_empty),
      .full (ctx_full)
  );

  assign wctx = ctx_pop ? ctx_head : wctx_q;

  always_ff @(posedge clk) begin
    if (ctx_pop) wctx_q <= ctx_head;
  end

  // bins t and t + M/2 leave the core one after the other
  assign is_high = core_out_first ? 1'b0 : odd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) odd_q <= 1'b0;
    else if (core_out_valid) odd_q <= !is_high;
  end

  always_ff @(posedge clk) begin
    if (core_out_valid && !is_high) begin
      low_q <= core_out_data;
      bin_q <= core_out_bin[WordAddrW-1:0];
    end
  end

  // occupied bins: t <= (NZC-1)/2 low, t >= M/2 - (NZC-1)/2 high
  assign keep_low = wctx.short_seq ? (bin_q <= WordAddrW'(ShortEdge))
                                   : (bin_q <= WordAddrW'(LongEdge));
  assign keep_high = wctx.short_seq ? (bin_q >= WordAddrW'(ShortHalfWords - ShortEdge))
                                    : (bin_q >= WordAddrW'(LongHalfWords - LongEdge));
  assign write_req = core_out_valid && is_high;
  assign write_last = write_req && (wctx.short_seq ? (core_out_bin == PointW'(FftShort - 1))
                                                   : (core_out_bin == PointW'(FftLong - 1)));

  always_comb begin
    exps = exps_q;
    if (ctx_pop) exps[ctx_head.antenna] = core_out_exponent;
  end

  assign complete_now = write_last && (wctx.antenna == ant_t'(NumAntennas - 1));

  // a dropped job reports with zero exponents, which the scheduler never uses
  always_ff @(posedge clk) begin
    exps_q <= exps;
    if (drop_job) begin
      record_q <= '{
          dropped: 1'b1,
          record: '{
              cell_id: drop_entry.cell_id,
              slot: drop_entry.slot,
              half: drop_entry.half,
              rep: drop_entry.rep,
              exponent: '0
          }
      };
    end else if (write_last) begin
      record_q <= '{
          dropped: 1'b0,
          record: '{
              cell_id: wctx.cell_id,
              slot: wctx.slot,
              half: wctx.half,
              rep: wctx.rep,
              exponent: exps
          }
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) complete_q <= 1'b0;
    else complete_q <= complete_now || drop_job;
  end

  // one pulse per saturated antenna block, with the write of its last word
  always_ff @(posedge clk) begin
    if (!rst_n) sat_q <= '0;
    else begin
      for (int c = 0; c < NumCells; c++) begin
        sat_q[c] <= write_last && core_out_saturated && (wctx.cell_id == cell_t'(c));
      end
    end
  end

  assign stat.sat = sat_q;

  // spectra stored
  assign half.fft_done = complete_q;
  assign half.fft_done_cell = record_q.record.cell_id;
  assign half.fft_done_half = record_q.record.half;

  ykp_fft_fifo #(
      .Depth(DoneDepth),
      .Width($bits(result_t))
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .push (complete_q),
      .wdata(record_q),
      .pop  (done_pop),
      .rdata(done_head),
      .empty(done_empty),
      .full (done_full)
  );

  assign done.valid = !done_empty;
  assign done.done  = done_head.record;

  // port registers; a bank never sees a read and a write in one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_en_q <= '0;
      port_we_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        port_en_q[b] <= (write_req && wctx.antenna[0] == b[0])
            || (read_req && antenna_q[0] == b[0]);
        port_we_q[b] <= write_req && wctx.antenna[0] == b[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (write_req && wctx.antenna[0] == b[0]) begin
        port_cell_q[b] <= wctx.cell_id;
        port_half_q[b] <= wctx.half;
        port_addr_q[b] <= {wctx.antenna[1], bin_q};
        port_wdata_q[b] <= {
          keep_high ? core_out_data : cplx_t'('0), keep_low ? low_q : cplx_t'('0)
        };
      end else if (read_req && antenna_q[0] == b[0]) begin
        port_cell_q[b] <= job_q.cell_id;
        port_half_q[b] <= job_q.half;
        port_addr_q[b] <= {antenna_q[1], word_q};
      end
    end
  end

  assign port0.en = port_en_q[0];
  assign port0.we = port_we_q[0];
  assign port0.cell_id = port_cell_q[0];
  assign port0.half = port_half_q[0];
  assign port0.bank = 1'b0;
  assign port0.addr = port_addr_q[0];
  assign port0.wdata = port_wdata_q[0];

  assign port1.en = port_en_q[1];
  assign port1.we = port_we_q[1];
  assign port1.cell_id = port_cell_q[1];
  assign port1.half = port_half_q[1];
  assign port1.bank = 1'b1;
  assign port1.addr = port_addr_q[1];
  assign port1.wdata = port_wdata_q[1];

  // the open count is watched by the checker
  logic unused_bits;
  assign unused_bits = ^{
    ctx_empty, done_full, open_jobs, drop_entry.short_seq, drop_entry.peak, drop_entry.energy_len
  };

endmodule
