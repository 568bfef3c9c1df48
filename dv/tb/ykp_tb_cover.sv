// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        s_lane0_tvalid,
    input logic        s_lane0_tready,
    input logic [ 3:0] s_lane0_tuser,
    input logic        s_lane2_tvalid,
    input logic        s_lane2_tready,
    input logic [ 3:0] s_lane2_tuser,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic [31:0] s_apb_prdata,
    input logic        s_apb_pready,
    input logic [ 0:0] m_axi_arid,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 0:0] m_axi_rid,
    input logic [63:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [63:0] m_axi_wdata,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [ 0:0] m_axi_bid,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready
);

  localparam int unsigned NumCells = 2;
  localparam int unsigned DescWords = 18;
  localparam int unsigned RecordWords = 4;
  localparam int unsigned NumIrqBits = 8;
  localparam longint unsigned BudgetReset = 80000;

  // slack on the budget expiry estimate, which is taken from the antenna-0 marker only
  localparam longint unsigned ExpiryMargin = 1000;

  localparam logic [7:0] RegCtrl = 8'h00;
  localparam logic [7:0] RegIrqStatus = 8'h08;
  localparam logic [7:0] RegRringLog2 = 8'h2C;
  localparam logic [7:0] RegRringRd = 8'h34;
  localparam logic [7:0] RegBudget = 8'h48;

  localparam logic [7:0] RecDetection = 8'd1;
  localparam logic [7:0] RecSummary = 8'd2;
  localparam logic [7:0] RecDescError = 8'd3;

  typedef struct {
    logic [7:0] tag;
    bit long_size;
    bit two_reps;
    bit ncs_zero;
    bit started;
    longint unsigned samples;
    longint unsigned budget;
    longint unsigned end_cycle;
  } occasion_t;

  // occasions of valid descriptors, keyed by cell and start subframe
  occasion_t occasions[int];

  longint unsigned cycle;
  logic [15:0] subframe[NumCells];
  logic [63:0] desc_words[NumCells][DescWords];
  int unsigned desc_beat[NumCells];
  bit desc_error[NumCells];
  longint unsigned budget[NumCells];
  longint unsigned budget_at_fetch[NumCells];
  logic [15:0] ring_written[NumCells];
  logic [15:0] ring_read[NumCells];
  logic [3:0] ring_log2[NumCells];
  logic [63:0] rec_words[RecordWords];
  int unsigned rec_beat;
  int rec_cell;
  int rec_index;
  bit rec_known;
  int apb_cell;

  // one-cycle events, sampled by the cover properties at the next edge
  logic ev_long_complete;
  logic ev_short_complete;
  logic ev_two_reps_complete;
  logic ev_ncs_zero_complete;
  logic ev_cell1_complete;
  logic ev_detection;
  logic [4:0] ev_status;
  logic ev_code_invalid;
  logic ev_code_late;
  logic ev_overflow_flag;
  logic ev_ring_full;
  logic ev_abort_in_capture;
  logic ev_early_expiry;
  logic [NumIrqBits-1:0] ev_irq_status;

  function automatic int key(int cell_id, logic [15:0] start);
    return cell_id * 65536 + start;
  endfunction

  function automatic bit in_range(longint unsigned value, longint unsigned low,
                                  longint unsigned high);
    return value >= low && value <= high;
  endfunction

  // descriptor as fetched, with the validity rules of the descriptor ring
  function automatic void take_descriptor(int cell_id);
    logic [63:0] word0 = desc_words[cell_id][0];
    logic [63:0] word1 = desc_words[cell_id][1];
    logic [15:0] start = word0[15:0];
    logic [9:0] ncs = word0[61:52];
    logic [7:0] ratio = word1[39:32];
    logic [3:0] fft_log2 = word1[43:40];
    logic [3:0] reps = word1[47:44];
    logic [6:0] root_count = word1[54:48];
    bit long_size = ratio == 24 && fft_log2 == 10 && (reps == 1 || reps == 2);
    bit short_size = ratio == 16 && fft_log2 == 8 && reps == 1;
    int unsigned nzc = long_size ? 839 : 139;
    bit valid = (long_size || short_size) && ncs < nzc && in_range(root_count, 1, 64);
    occasion_t entry;
    for (int r = 0; r < 64 && valid; r++) begin
      if (r < root_count && !in_range(desc_words[cell_id][2+r/4][16*(r%4)+:10], 1, nzc - 1))
        valid = 0;
    end
    if (!valid) return;

    // a late copy of an occasion already in capture keeps the entry
    if (occasions.exists(key(cell_id, start)) && occasions[key(cell_id, start)].started) return;
    entry.tag = word1[63:56];
    entry.long_size = long_size;
    entry.two_reps = reps == 2;
    entry.ncs_zero = ncs == 0;
    entry.started = 0;
    entry.samples = word0[35:16] + word0[51:36] + reps * (long_size ? 24576 : 4096);
    entry.budget = budget_at_fetch[cell_id];
    entry.end_cycle = 0;
    occasions[key(cell_id, start)] = entry;
  endfunction

  // antenna-0 marker of a cell: the capture of a matching occasion starts
  function automatic void take_marker(int cell_id);
    int index;
    subframe[cell_id] = subframe[cell_id] + 1;
    index = key(cell_id, subframe[cell_id]);
    if (occasions.exists(index) && !occasions[index].started) begin
      occasions[index].started   = 1;
      // a sample every 250/96 cycles on each antenna
      occasions[index].end_cycle = cycle + (occasions[index].samples * 250 + 95) / 96;
    end
  endfunction

  function automatic bit capturing(int cell_id);
    foreach (occasions[index]) begin
      if (index / 65536 == cell_id && occasions[index].started &&
          cycle <= occasions[index].end_cycle)
        return 1;
    end
    return 0;
  endfunction

  // expired well before its budget ran out: half reclaim or processing limit
  function automatic bit expired_early(int index);
    return occasions[index].started &&
        cycle + ExpiryMargin < occasions[index].end_cycle + occasions[index].budget;
  endfunction

  function automatic logic [15:0] ring_size(int cell_id);
    return 16'(1 << (ring_log2[cell_id] > 12 ? 12 : ring_log2[cell_id]));
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] merged = old;
    for (int b = 0; b < 4; b++) if (strobes[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  always @(posedge clk) begin
    ev_long_complete <= 1'b0;
    ev_short_complete <= 1'b0;
    ev_two_reps_complete <= 1'b0;
    ev_ncs_zero_complete <= 1'b0;
    ev_cell1_complete <= 1'b0;
    ev_detection <= 1'b0;
    ev_status <= '0;
    ev_code_invalid <= 1'b0;
    ev_code_late <= 1'b0;
    ev_overflow_flag <= 1'b0;
    ev_ring_full <= 1'b0;
    ev_abort_in_capture <= 1'b0;
    ev_early_expiry <= 1'b0;
    ev_irq_status <= '0;

    if (!rst_n) begin
      cycle = 0;
      occasions.delete();
      rec_beat = 0;
      for (int c = 0; c < NumCells; c++) begin
        subframe[c] = 16'hFFFF;
        desc_beat[c] = 0;
        desc_error[c] = 0;
        budget[c] = BudgetReset;
        budget_at_fetch[c] = BudgetReset;
        ring_written[c] = 0;
        ring_read[c] = 0;
        ring_log2[c] = 0;
      end
    end else begin
      cycle++;

      // antenna-0 streams of the two cells
      if (s_lane0_tvalid && s_lane0_tready && s_lane0_tuser[2:0] == 3'b000 && s_lane0_tuser[3])
        take_marker(0);
      if (s_lane2_tvalid && s_lane2_tready && s_lane2_tuser[2:0] == 3'b100 && s_lane2_tuser[3])
        take_marker(1);

      // descriptor fetch
      if (m_axi_arvalid && m_axi_arready) begin
        desc_beat[m_axi_arid] = 0;
        desc_error[m_axi_arid] = 0;
        budget_at_fetch[m_axi_arid] = budget[m_axi_arid];
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (desc_beat[m_axi_rid] < DescWords)
          desc_words[m_axi_rid][desc_beat[m_axi_rid]] = m_axi_rdata;
        if (m_axi_rresp != 2'b00) desc_error[m_axi_rid] = 1;
        desc_beat[m_axi_rid]++;
        if (m_axi_rlast && !desc_error[m_axi_rid] && desc_beat[m_axi_rid] == DescWords)
          take_descriptor(m_axi_rid);
      end

      // records
      if (m_axi_wvalid && m_axi_wready) begin
        if (rec_beat < RecordWords) rec_words[rec_beat] = m_axi_wdata;
        rec_beat++;
        if (m_axi_wlast) begin
          rec_cell = rec_words[0][9];
          rec_index = key(rec_cell, rec_words[0][47:32]);
          rec_known = occasions.exists(rec_index) &&
              occasions[rec_index].tag == rec_words[0][55:48];
          if (rec_words[0][8]) ev_overflow_flag <= 1'b1;
          case (rec_words[0][7:0])
            RecDetection: ev_detection <= 1'b1;
            RecSummary: begin
              if (rec_words[1][2:0] <= 4) ev_status[rec_words[1][2:0]] <= 1'b1;
              if (rec_known && rec_words[1][2:0] == 0) begin
                if (occasions[rec_index].long_size) ev_long_complete <= 1'b1;
                else ev_short_complete <= 1'b1;
                if (occasions[rec_index].two_reps) ev_two_reps_complete <= 1'b1;
                if (occasions[rec_index].ncs_zero) ev_ncs_zero_complete <= 1'b1;
                if (rec_cell == 1) ev_cell1_complete <= 1'b1;
              end
              if (rec_known && rec_words[1][2:0] == 1 && expired_early(rec_index))
                ev_early_expiry <= 1'b1;
              if (rec_known) occasions.delete(rec_index);
            end
            RecDescError: begin
              if (rec_words[1][7:0] == 1) ev_code_invalid <= 1'b1;
              if (rec_words[1][7:0] == 2) ev_code_late <= 1'b1;
            end
            default: ;
          endcase
          rec_beat = 0;
        end
      end

      // report ring filled by a write response, counted from the responses
      if (m_axi_bvalid && m_axi_bready) begin
        ring_written[m_axi_bid]++;
        if (16'(ring_written[m_axi_bid] - ring_read[m_axi_bid]) == ring_size(m_axi_bid))
          ev_ring_full <= 1'b1;
      end

      // register accesses
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr[11:8] inside {4'h1, 4'h2})
      begin
        apb_cell = s_apb_paddr[11:8] - 1;
        if (s_apb_pwrite) begin
          case (s_apb_paddr[7:0])
            RegCtrl:
            if (s_apb_pstrb[0] && s_apb_pwdata[1] && capturing(apb_cell))
              ev_abort_in_capture <= 1'b1;
            RegBudget:
            budget[apb_cell] = merge(32'(budget[apb_cell]), s_apb_pwdata, s_apb_pstrb) & 32'hF_FFFF;
            RegRringRd:
            ring_read[apb_cell] = merge({16'h0, ring_read[apb_cell]}, s_apb_pwdata, s_apb_pstrb);
            RegRringLog2: if (s_apb_pstrb[0]) ring_log2[apb_cell] = s_apb_pwdata[3:0];
            default: ;
          endcase
        end else if (s_apb_paddr[7:0] == RegIrqStatus) begin
          ev_irq_status <= s_apb_prdata[NumIrqBits-1:0];
        end
      end
    end
  end

  // occasion kinds completed
  c_long_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_long_complete);
  c_short_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_short_complete);
  c_two_reps_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_two_reps_complete);
  c_ncs_zero_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ncs_zero_complete);
  c_cell1_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_cell1_complete);
  c_detection :
  cover property (@(posedge clk) disable iff (!rst_n) ev_detection);

  // summary status
  c_status_complete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_status[0]);
  c_status_expired :
  cover property (@(posedge clk) disable iff (!rst_n) ev_status[1]);
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) ev_status[2]);
  c_status_incomplete :
  cover property (@(posedge clk) disable iff (!rst_n) ev_status[3]);
  c_status_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) ev_status[4]);

  // descriptor error codes
  c_code_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) ev_code_invalid);
  c_code_late :
  cover property (@(posedge clk) disable iff (!rst_n) ev_code_late);

  // rings, abort and expiry
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ev_ring_full);
  c_overflow_flag :
  cover property (@(posedge clk) disable iff (!rst_n) ev_overflow_flag);
  c_abort_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) ev_abort_in_capture);
  c_early_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) ev_early_expiry);

  // interrupt status bits read back
  c_irq_record :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[0]);
  c_irq_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[1]);
  c_irq_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[2]);
  c_irq_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[3]);
  c_irq_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[4]);
  c_irq_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[5]);
  c_irq_abort_done :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[6]);
  c_irq_stream_error :
  cover property (@(posedge clk) disable iff (!rst_n) ev_irq_status[7]);

endmodule

bind ykp_top ykp_tb_cover u_tb_cover (.*);
