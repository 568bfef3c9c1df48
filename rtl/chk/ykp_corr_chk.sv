module ykp_corr_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic item_valid,
    input logic item_ready,
    input item_t item,
    input logic prep_valid,
    input logic prep_ready,
    input root_t prep_root,
    input logic prep_short,
    input logic root_start,
    input logic bin_valid,
    input logic smem_en,
    input logic smem_we,
    input logic done_valid,
    input logic done_ready,
    input pdp_done_t done,
    input logic data_valid,
    input logic issue,
    input logic ctx_full,
    input logic token_push,
    input logic token_full,
    input logic tr_start,
    input logic [3:0] ctx_count,
    input logic done_push,
    input logic done_full,
    input logic cmb_read,
    input logic [1:0] cmb_target,
    input logic wr_en,
    input logic [1:0] wr_target,
    input logic det_en,
    input logic [1:0] det_target
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes
  a_item_stable :
  assert property (item_valid && !item_ready |=> item_valid && $stable(item));

  a_prep_stable :
  assert property (prep_valid && !prep_ready |=> prep_valid && $stable(
      prep_root
  ) && $stable(
      prep_short
  ));

  a_done_stable :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done));

  // root bins meet the spectrum words
  a_bins_present :
  assert property (data_valid |-> bin_valid);

  a_start_spacing :
  assert property (root_start |=> !root_start [* 127]);

  a_read_only :
  assert property (smem_en |-> !smem_we);

  // queues
  a_ctx_no_overflow :
  assert property (issue |-> !ctx_full);

  a_ctx_no_underflow :
  assert property (tr_start |-> ctx_count != '0);

  a_token_no_overflow :
  assert property (token_push |-> !token_full);

  a_done_no_overflow :
  assert property (done_push |-> !done_full);

  // combine and detector never share a buffer
  a_read_exclusive :
  assert property (cmb_read && det_en |-> cmb_target != det_target);

  a_write_exclusive :
  assert property (wr_en && det_en |-> wr_target != det_target);

endmodule

bind ykp_corr ykp_corr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .item_valid(item.valid),
    .item_ready(item.ready),
    .item(item.item),
    .prep_valid(root.prep_valid),
    .prep_ready(root.prep_ready),
    .prep_root(root.prep_root),
    .prep_short(root.prep_short),
    .root_start(root.start),
    .bin_valid(root.bin_valid),
    .smem_en(smem.en),
    .smem_we(smem.we),
    .done_valid(done.valid),
    .done_ready(done.ready),
    .done(done.done),
    .data_valid(data_valid),
    .issue(issue),
    .ctx_full(ctx_full),
    .token_push(token_push),
    .token_full(token_full),
    .tr_start(tr_start),
    .ctx_count(u_queue.ctx_count_q),
    .done_push(u_queue.done_push),
    .done_full(u_queue.done_full),
    .cmb_read(u_pdp.cmb_read),
    .cmb_target(u_pdp.cmb_target),
    .wr_en(u_pdp.wr_en),
    .wr_target(u_pdp.wr_target),
    .det_en(pdp_rd.en),
    .det_target(u_pdp.det_target)
);
