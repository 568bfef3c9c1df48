module ykp_corr_queue
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // items started and tokens taken
    input  logic  issue,
    input  logic  token_push,
    input  item_t next_item,
    output logic  ctx_full,
    output logic  token_full,
    input  logic  kill_hit,
    input  cell_t kill_hit_cell,
    input  logic  kill_hit_buf,

    // transform contexts, indexed by parity
    input logic tr_start,
    input logic tr_parity,
    output cell_t [1:0] ctx_cell,
    output logic [1:0] ctx_buf,
    output logic [1:0] ctx_write_only,
    output logic [1:0] ctx_sum,
    output logic [1:0] ctx_killed,

    // combine finished
    input logic cmp_valid,
    input logic cmp_parity,
    input logic [PdpSumW-1:0] cmp_total,

    // detector
    output logic done_valid,
    input logic done_ready,
    output pdp_done_t done
);

  localparam int unsigned CtxDepth = 8;
  localparam int unsigned CtxPtrW = $clog2(CtxDepth);
  localparam int unsigned TokenDepth = 8;
  localparam int unsigned TokenPtrW = $clog2(TokenDepth);
  localparam int unsigned DoneDepth = 16;
  localparam int unsigned DonePtrW = $clog2(DoneDepth);
  localparam int unsigned StampW = 5;

  // items in flight
  item_t [CtxDepth-1:0] ctx_mem_q;
  logic [CtxDepth-1:0] ctx_kill_q;
  logic [CtxPtrW-1:0] ctx_wr_q;
  logic [CtxPtrW-1:0] ctx_rd_q;
  logic [CtxPtrW:0] ctx_count_q;
  logic [CtxDepth-1:0] ctx_hit;
  item_t head;
  logic head_killed;

  assign ctx_full = ctx_count_q == (CtxPtrW + 1)'(CtxDepth);
  assign head = ctx_mem_q[ctx_rd_q];

  always_comb begin
    for (int e = 0; e < CtxDepth; e++) begin
      ctx_hit[e] = kill_hit && ctx_mem_q[e].cell_id == kill_hit_cell &&
          ctx_mem_q[e].pdp_buf == kill_hit_buf;
    end
  end

  assign head_killed = ctx_kill_q[ctx_rd_q] | ctx_hit[ctx_rd_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_kill_q <= '0;
      ctx_wr_q <= '0;
      ctx_rd_q <= '0;
      ctx_count_q <= '0;
    end else begin
      ctx_kill_q <= ctx_kill_q | ctx_hit;
      if (issue) begin
        ctx_kill_q[ctx_wr_q] <= 1'b0;
        ctx_wr_q <= ctx_wr_q + CtxPtrW'(1);
      end
      if (tr_start) ctx_rd_q <= ctx_rd_q + CtxPtrW'(1);
      ctx_count_q <= ctx_count_q + (CtxPtrW + 1)'(issue) - (CtxPtrW + 1)'(tr_start);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) ctx_mem_q[ctx_wr_q] <= next_item;
  end

  // contexts of the transforms leaving the IFFT
  item_t [1:0] cur_q;
  logic  [1:0] cur_killed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_killed_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (kill_hit && cur_q[p].cell_id == kill_hit_cell && cur_q[p].pdp_buf == kill_hit_buf) begin
          cur_killed_q[p] <= 1'b1;
        end
      end
      if (tr_start) cur_killed_q[tr_parity] <= head_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (tr_start) cur_q[tr_parity] <= head;
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      ctx_cell[p] = cur_q[p].cell_id;
      ctx_buf[p] = cur_q[p].pdp_buf;
      ctx_write_only[p] = cur_q[p].first;
      ctx_sum[p] = cur_q[p].last;
    end
  end

  assign ctx_killed = cur_killed_q;

  // started and combined transforms, for token order
  logic [StampW-1:0] started_q;
  logic [StampW-1:0] completed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q   <= '0;
      completed_q <= '0;
    end else begin
      if (issue) started_q <= started_q + StampW'(1);
      if (cmp_valid) completed_q <= completed_q + StampW'(1);
    end
  end

  // end tokens wait for every item started before them
  item_t [TokenDepth-1:0] token_mem_q;
  logic [TokenDepth-1:0][StampW-1:0] token_stamp_q;
  logic [TokenPtrW-1:0] token_wr_q;
  logic [TokenPtrW-1:0] token_rd_q;
  logic [TokenPtrW:0] token_count_q;
  logic [StampW-1:0] token_wait;
  logic token_pop;
  logic pdp_push;
  logic done_full;

  assign token_full = token_count_q == (TokenPtrW + 1)'(TokenDepth);
  assign token_wait = token_stamp_q[token_rd_q] - completed_q;
  assign pdp_push = cmp_valid && cur_q[cmp_parity].last && !cur_killed_q[cmp_parity];
  assign token_pop = token_count_q != '0 && (token_wait == '0 || token_wait[StampW-1]) &&
      !pdp_push && !done_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_wr_q <= '0;
      token_rd_q <= '0;
      token_count_q <= '0;
    end else begin
      if (token_push) token_wr_q <= token_wr_q + TokenPtrW'(1);
      if (token_pop) token_rd_q <= token_rd_q + TokenPtrW'(1);
      token_count_q <= token_count_q + (TokenPtrW + 1)'(token_push) - (TokenPtrW + 1)'(token_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (token_push) begin
      token_mem_q[token_wr_q]   <= next_item;
      token_stamp_q[token_wr_q] <= started_q;
    end
  end

  // results and tokens in order to the detector
  pdp_done_t [DoneDepth-1:0] done_mem_q;
  logic [DonePtrW-1:0] done_wr_q;
  logic [DonePtrW-1:0] done_rd_q;
  logic [DonePtrW:0] done_count_q;
  logic done_push;
  logic done_pop;
  pdp_done_t done_entry;
  item_t source;

  assign done_full = done_count_q == (DonePtrW + 1)'(DoneDepth);
  assign done_push = pdp_push || token_pop;
  assign done_pop = done_valid && done_ready;
  assign source = pdp_push ? cur_q[cmp_parity] : token_mem_q[token_rd_q];

  always_comb begin
    done_entry = '0;
    done_entry.kind = source.kind;
    done_entry.cell_id = source.cell_id;
    done_entry.slot = source.slot;
    done_entry.root_pos = source.root_pos;
    done_entry.root = source.root;
    done_entry.short_seq = source.short_seq;
    done_entry.pdp_buf = source.pdp_buf;
    done_entry.root_exp = source.root_exp;
    done_entry.total = pdp_push ? cmp_total : '0;
    done_entry.status = pdp_push ? StatusOk : source.status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_wr_q <= '0;
      done_rd_q <= '0;
      done_count_q <= '0;
    end else begin
      if (done_push) done_wr_q <= done_wr_q + DonePtrW'(1);
      if (done_pop) done_rd_q <= done_rd_q + DonePtrW'(1);
      done_count_q <= done_count_q + (DonePtrW + 1)'(done_push) - (DonePtrW + 1)'(done_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) done_mem_q[done_wr_q] <= done_entry;
  end

  assign done_valid = done_count_q != '0;
  assign done = done_mem_q[done_rd_q];

  logic unused_source;
  assign unused_source = ^{source.antenna, source.rep, source.half, source.align_shift,
                           source.first, source.last};

endmodule
