module ykp_corr
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_item_if.corr item,
    ykp_smem_port_if.master smem,
    ykp_root_if.corr root,
    ykp_pdp_done_if.corr done,
    ykp_pdp_rd_if.pdp pdp_rd
);

  localparam int unsigned ProductW = 18;
  localparam int unsigned IfftW = 20;
  localparam int unsigned PdpShift = 0;

  // item intake, root generator and spectrum reads
  logic data_valid;
  logic data_first;
  logic data_short;
  logic [ExpW-1:0] data_align;
  logic ctx_full;
  logic token_full;
  logic issue;
  logic token_push;
  item_t next_item;
  logic kill_hit;
  cell_t kill_hit_cell;
  logic kill_hit_buf;

  ykp_corr_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .item_valid(item.valid),
      .item_ready(item.ready),
      .item(item.item),
      .kill(item.kill),
      .kill_cell(item.kill_cell),
      .kill_slot(item.kill_slot),
      .prep_valid(root.prep_valid),
      .prep_ready(root.prep_ready),
      .prep_root(root.prep_root),
      .prep_short(root.prep_short),
      .root_start(root.start),
      .smem_en(smem.en),
      .smem_cell(smem.cell_id),
      .smem_half(smem.half),
      .smem_bank(smem.bank),
      .smem_addr(smem.addr),
      .data_valid(data_valid),
      .data_first(data_first),
      .data_short(data_short),
      .data_align(data_align),
      .ctx_full(ctx_full),
      .token_full(token_full),
      .issue(issue),
      .token_push(token_push),
      .next_item(next_item),
      .kill_hit(kill_hit),
      .kill_hit_cell(kill_hit_cell),
      .kill_hit_buf(kill_hit_buf)
  );

  assign smem.we = 1'b0;
  assign smem.wdata = '0;

  // alignment and conjugate multiply
  logic product_valid;
  logic product_first;
  logic product_short;
  logic [1:0][ProductW-1:0] product_i;
  logic [1:0][ProductW-1:0] product_q;

  ykp_corr_mult #(
      .OutW(ProductW)
  ) u_mult (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_valid),
      .in_first(data_first),
      .in_short(data_short),
      .in_align(data_align),
      .in_word(smem.rdata),
      .in_bin(root.bin),
      .out_valid(product_valid),
      .out_first(product_first),
      .out_short(product_short),
      .out_i(product_i),
      .out_q(product_q)
  );

  // IFFT
  logic z_valid;
  logic z_first;
  logic z_short;
  logic [1:0][IfftW-1:0] z_i;
  logic [1:0][IfftW-1:0] z_q;

  ykp_ifft2 #(
      .InW  (ProductW),
      .DataW(IfftW)
  ) u_ifft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(product_valid),
      .in_first(product_first),
      .in_short(product_short),
      .in_i(product_i),
      .in_q(product_q),
      .out_valid(z_valid),
      .out_first(z_first),
      .out_short(z_short),
      .out_i(z_i),
      .out_q(z_q)
  );

  // power and point order
  logic tr_start;
  logic tr_parity;
  logic pt_valid;
  logic pt_first;
  logic pt_last;
  logic pt_parity;
  logic [WordAddrW-1:0] pt_addr;
  pdp_t [1:0] pt_point;

  ykp_corr_power #(
      .DataW(IfftW),
      .PdpShift(PdpShift)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(z_valid),
      .in_first(z_first),
      .in_short(z_short),
      .in_i(z_i),
      .in_q(z_q),
      .tr_start(tr_start),
      .tr_parity(tr_parity),
      .out_valid(pt_valid),
      .out_first(pt_first),
      .out_last(pt_last),
      .out_parity(pt_parity),
      .out_addr(pt_addr),
      .out_point(pt_point)
  );

  // contexts, end tokens and results
  cell_t [1:0] ctx_cell;
  logic [1:0] ctx_buf;
  logic [1:0] ctx_write_only;
  logic [1:0] ctx_sum;
  logic [1:0] ctx_killed;
  logic cmp_valid;
  logic cmp_parity;
  logic [PdpSumW-1:0] cmp_total;

  ykp_corr_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue),
      .token_push(token_push),
      .next_item(next_item),
      .ctx_full(ctx_full),
      .token_full(token_full),
      .kill_hit(kill_hit),
      .kill_hit_cell(kill_hit_cell),
      .kill_hit_buf(kill_hit_buf),
      .tr_start(tr_start),
      .tr_parity(tr_parity),
      .ctx_cell(ctx_cell),
      .ctx_buf(ctx_buf),
      .ctx_write_only(ctx_write_only),
      .ctx_sum(ctx_sum),
      .ctx_killed(ctx_killed),
      .cmp_valid(cmp_valid),
      .cmp_parity(cmp_parity),
      .cmp_total(cmp_total),
      .done_valid(done.valid),
      .done_ready(done.ready),
      .done(done.done)
  );

  // PDP buffers and combine
  ykp_pdp u_pdp (
      .clk(clk),
      .rst_n(rst_n),
      .pt_valid(pt_valid),
      .pt_first(pt_first),
      .pt_last(pt_last),
      .pt_parity(pt_parity),
      .pt_addr(pt_addr),
      .pt_point(pt_point),
      .ctx_cell(ctx_cell),
      .ctx_buf(ctx_buf),
      .ctx_write_only(ctx_write_only),
      .ctx_sum(ctx_sum),
      .ctx_killed(ctx_killed),
      .cmp_valid(cmp_valid),
      .cmp_parity(cmp_parity),
      .cmp_total(cmp_total),
      .pdp_rd(pdp_rd)
  );

  // bins are checked against the read tags in the checker
  logic unused_bin_valid;
  assign unused_bin_valid = root.bin_valid;

endmodule
