module ykp_corr_issue
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // items from the scheduler
    input  logic  item_valid,
    output logic  item_ready,
    input  item_t item,
    input  logic  kill,
    input  cell_t kill_cell,
    input  slot_t kill_slot,

    // root generator
    output logic  prep_valid,
    input  logic  prep_ready,
    output root_t prep_root,
    output logic  prep_short,
    output logic  root_start,

    // sample memory reads
    output logic smem_en,
    output cell_t smem_cell,
    output half_t smem_half,
    output logic smem_bank,
    output logic [BankAddrW-1:0] smem_addr,

    // read tags, aligned with the read data
    output logic data_valid,
    output logic data_first,
    output logic data_short,
    output logic [ExpW-1:0] data_align,

    // queue
    input  logic  ctx_full,
    input  logic  token_full,
    output logic  issue,
    output logic  token_push,
    output item_t next_item,
    output logic  kill_hit,
    output cell_t kill_hit_cell,
    output logic  kill_hit_buf
);

  localparam int unsigned PrepCycles = 400;
  localparam int unsigned TimerW = $clog2(PrepCycles + 1);
  localparam int unsigned WordCountW = 9;
  localparam int unsigned LastLong = FftLong / 2 - 1;
  localparam int unsigned LastShort = FftShort / 2 - 1;
  localparam int unsigned ReadDelay = 6;
  localparam int unsigned DataLat = SmemRdLat;

  // item register
  logic  next_valid_q;
  item_t next_q;
  logic  accept;

  logic  out_of_reset_q;

  // no item is taken while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  assign item_ready = out_of_reset_q && !next_valid_q;
  assign accept = item_valid && item_ready;

  // root of each cell whose last item has not been accepted
  logic  [NumCells-1:0] open_q;
  logic  [NumCells-1:0] open_buf_q;
  slot_t [NumCells-1:0] open_slot_q;
  logic  [NumCells-1:0] open_mid;
  logic  [NumCells-1:0] open_buf_mid;
  slot_t [NumCells-1:0] open_slot_mid;

  always_comb begin
    open_mid = open_q;
    open_buf_mid = open_buf_q;
    open_slot_mid = open_slot_q;
    if (accept && item.kind == ItemIfft) begin
      if (item.first) begin
        open_mid[item.cell_id] = !item.last;
        open_buf_mid[item.cell_id] = item.pdp_buf;
        open_slot_mid[item.cell_id] = item.slot;
      end else if (item.last) begin
        open_mid[item.cell_id] = 1'b0;
      end
    end
  end

  // kill discards the open root of the occasion
  logic drop_next;
  logic drop_incoming;

  assign kill_hit = kill && open_mid[kill_cell] && open_slot_mid[kill_cell] == kill_slot;
  assign kill_hit_cell = kill_cell;
  assign kill_hit_buf = open_buf_mid[kill_cell];

  assign drop_next = kill_hit && next_valid_q && next_q.kind == ItemIfft &&
      next_q.cell_id == kill_hit_cell && next_q.pdp_buf == kill_hit_buf;
  assign drop_incoming = kill_hit && accept && item.kind == ItemIfft &&
      item.cell_id == kill_hit_cell && item.pdp_buf == kill_hit_buf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      open_buf_q <= '0;
      open_slot_q <= '0;
    end else begin
      open_q <= open_mid;
      open_buf_q <= open_buf_mid;
      open_slot_q <= open_slot_mid;
      if (kill_hit) open_q[kill_cell] <= 1'b0;
    end
  end

  // root preparation
  logic prepared_q;
  root_t prepared_root_q;
  logic prepared_short_q;
  logic [TimerW-1:0] timer_q;
  logic preparing_q;
  logic next_ifft;
  logic prep_match;
  logic prep_done;

  assign next_ifft = next_valid_q && next_q.kind == ItemIfft && !drop_next;
  assign prep_match = prepared_q && prepared_root_q == next_q.root &&
      prepared_short_q == next_q.short_seq;
  // prep_ready rises again once the new root is in place; the timer keeps the 400-cycle bound
  assign prep_done = !preparing_q || timer_q == TimerW'(PrepCycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_valid <= 1'b0;
      prep_root <= '0;
      prep_short <= 1'b0;
      prepared_q <= 1'b0;
      prepared_root_q <= '0;
      prepared_short_q <= 1'b0;
      timer_q <= '0;
      preparing_q <= 1'b0;
    end else begin
      if (!prep_done) timer_q <= timer_q + TimerW'(1);
      if (prep_ready) preparing_q <= 1'b0;
      if (prep_valid && prep_ready) begin
        preparing_q <= 1'b1;
        prep_valid <= 1'b0;
        prepared_q <= 1'b1;
        prepared_root_q <= prep_root;
        prepared_short_q <= prep_short;
        timer_q <= '0;
      end else if (!prep_valid && next_ifft && !prep_match) begin
        prep_valid <= 1'b1;
        prep_root  <= next_q.root;
        prep_short <= next_q.short_seq;
      end
    end
  end

  // start of an item, one every M/2 cycles
  logic [WordCountW-1:0] slot_count_q;

  assign issue = next_ifft && prep_match && prep_done && !prep_valid &&
      slot_count_q == '0 && !ctx_full;
  assign token_push = next_valid_q && next_q.kind == ItemEnd && !token_full;
  assign next_item = next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) slot_count_q <= '0;
    else if (issue)
      slot_count_q <= next_q.short_seq ? WordCountW'(LastShort) : WordCountW'(LastLong);
    else if (slot_count_q != '0) slot_count_q <= slot_count_q - WordCountW'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else begin
      if (issue || token_push || drop_next) next_valid_q <= 1'b0;
      if (accept && !drop_incoming) next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) next_q <= item;
  end

  // read sequence starts so that the words meet the root bins
  logic [ReadDelay-1:0] go_q;
  cell_t pending_cell_q;
  half_t pending_half_q;
  ant_t pending_antenna_q;
  logic pending_short_q;
  logic [ExpW-1:0] pending_align_q;

  always_ff @(posedge clk) begin
    if (!rst_n) go_q <= '0;
    else go_q <= {go_q[ReadDelay-2:0], issue};
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending_cell_q <= next_q.cell_id;
      pending_half_q <= next_q.half;
      pending_antenna_q <= next_q.antenna;
      pending_short_q <= next_q.short_seq;
      pending_align_q <= next_q.align_shift;
    end
  end

  assign root_start = go_q[0];

  logic reading_q;
  logic [WordCountW-1:0] word_q;
  logic read_short_q;
  logic [ExpW-1:0] read_align_q;
  logic read_last;
  logic read_upper_q;

  assign read_last = word_q == (read_short_q ? WordCountW'(LastShort) : WordCountW'(LastLong));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      word_q <= '0;
      read_short_q <= 1'b0;
      read_align_q <= '0;
      smem_cell <= '0;
      smem_half <= '0;
      smem_bank <= 1'b0;
      read_upper_q <= 1'b0;
    end else if (go_q[ReadDelay-1]) begin
      reading_q <= 1'b1;
      word_q <= '0;
      read_short_q <= pending_short_q;
      read_align_q <= pending_align_q;
      smem_cell <= pending_cell_q;
      smem_half <= pending_half_q;
      smem_bank <= pending_antenna_q[0];
      read_upper_q <= pending_antenna_q[1];
    end else if (reading_q) begin
      word_q <= word_q + WordCountW'(1);
      if (read_last) reading_q <= 1'b0;
    end
  end

  assign smem_en   = reading_q;
  assign smem_addr = {read_upper_q, word_q};

  // tags follow the read latency
  logic [DataLat-1:0] tag_valid_q;
  logic [DataLat-1:0] tag_first_q;
  logic [DataLat-1:0] tag_short_q;
  logic [DataLat-1:0][ExpW-1:0] tag_align_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_first_q <= '0;
      tag_short_q <= '0;
      tag_align_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[DataLat-2:0], reading_q};
      tag_first_q <= {tag_first_q[DataLat-2:0], reading_q && word_q == '0};
      tag_short_q <= {tag_short_q[DataLat-2:0], read_short_q};
      tag_align_q <= {tag_align_q[DataLat-2:0], read_align_q};
    end
  end

  assign data_valid = tag_valid_q[DataLat-1];
  assign data_first = tag_first_q[DataLat-1];
  assign data_short = tag_short_q[DataLat-1];
  assign data_align = tag_align_q[DataLat-1];

endmodule
