// the points watch the item handshake, the busy and abort lines, the ring indices and the writer's
// events inside ykp_ul_top, because records alone do not show which unit held work at an abort
/* verilator lint_off UNUSEDSIGNAL */
module ykp_ul_tb_cover
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic item_fire,
    input item_t item,
    input logic [NumCells-1:0] abort,
    input logic [NumCells-1:0] rd_busy,
    input logic [NumCells-1:0] chest_busy,
    input logic [NumCells-1:0] mmse_busy,
    input logic [NumCells-1:0] eq_busy,
    input logic [NumCells-1:0] wr_busy,
    input logic [NumCells-1:0][RingLog2W-1:0] rring_log2,
    input logic [NumCells-1:0][RingIdxW-1:0] rring_rd,
    input logic [NumCells-1:0][RingIdxW-1:0] rring_wr,
    input logic fetch_rsp_valid,
    input logic fetch_rsp_error,
    input logic [NumCells-1:0] desc_error,
    input logic [NumCells-1:0] alloc_error,
    input logic [NumCells-1:0] read_error,
    input logic [NumCells-1:0] write_error,
    input logic [NumCells-1:0] report_error,
    input logic [NumCells-1:0] dropped,
    input logic [NumCells-1:0] expired
);

  // slot 0 of the allocation in work, per cell
  logic [NumCells-1:0] slot0_seen_q;
  logic [NumCells-1:0][DescSlotW-1:0] slot0_desc_q;
  logic [NumCells-1:0][AllocW-1:0] slot0_alloc_q;
  logic [NumCells-1:0][RbW-1:0] slot0_first_rb_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot0_seen_q <= '0;
    end else if (item_fire) begin
      slot0_seen_q[item.cell_id] <= !item.slot;
      slot0_desc_q[item.cell_id] <= item.desc_slot;
      slot0_alloc_q[item.cell_id] <= item.alloc;
      slot0_first_rb_q[item.cell_id] <= item.first_rb;
    end
  end

  logic hopping;
  assign hopping = item_fire && item.slot && slot0_seen_q[item.cell_id]
      && slot0_desc_q[item.cell_id] == item.desc_slot && slot0_alloc_q[item.cell_id] == item.alloc
      && slot0_first_rb_q[item.cell_id] != item.first_rb;

  // first cycle of an abort
  logic [NumCells-1:0] abort_q;
  logic [NumCells-1:0] abort_start;

  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= '0;
    else abort_q <= abort;
  end

  assign abort_start = abort & ~abort_q;

  // report ring holding its size in unread records
  function automatic logic [RingIdxW-1:0] ring_size(input logic [RingLog2W-1:0] log2);
    return RingIdxW'(1) << (int'(log2) > RingLog2Max ? RingLog2Max : int'(log2));
  endfunction

  logic ring_full;

  always_comb begin
    ring_full = 1'b0;
    for (int c = 0; c < NumCells; c++) begin
      if (RingIdxW'(rring_wr[c] - rring_rd[c]) == ring_size(rring_log2[c])) ring_full = 1'b1;
    end
  end

  // layers and spacing of issued items
  c_layers_1 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.layers == 3'd1);
  c_layers_2 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.layers == 3'd2);
  c_layers_3 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.layers == 3'd3);
  c_layers_4 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.layers == 3'd4);
  c_spacing_1 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.spacing == 3'd1);
  c_spacing_2 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.spacing == 3'd2);
  c_spacing_3 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.spacing == 3'd3);
  c_spacing_4 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.spacing == 3'd4);
  c_spacing_6 :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.spacing == 3'd6);

  // item shapes
  c_hopping :
  cover property (@(posedge clk) disable iff (!rst_n) hopping);
  c_shortened :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.slot && item.shortened);
  c_extended_cp :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.ext_cp);
  c_occ :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.slot && item.occ_neg != '0);
  c_phase_list_1rb :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.num_rb == RbW'(1));
  c_phase_list_2rb :
  cover property (@(posedge clk) disable iff (!rst_n) item_fire && item.num_rb == RbW'(2));

  // rows of the error table
  c_err_desc_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) desc_error != '0);
  c_err_alloc_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_error != '0);
  c_err_fetch_read :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_rsp_valid && fetch_rsp_error);
  c_err_grid_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_error != '0);
  c_err_output_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_error != '0);
  c_err_record_write :
  cover property (@(posedge clk) disable iff (!rst_n) report_error != '0);
  c_err_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) dropped != '0);
  c_err_expired :
  cover property (@(posedge clk) disable iff (!rst_n) expired != '0);

  // unit holding work of the cell when its abort starts
  c_abort_reader :
  cover property (@(posedge clk) disable iff (!rst_n) (abort_start & rd_busy) != '0);
  c_abort_estimator :
  cover property (@(posedge clk) disable iff (!rst_n) (abort_start & chest_busy) != '0);
  c_abort_weights :
  cover property (@(posedge clk) disable iff (!rst_n) (abort_start & mmse_busy) != '0);
  c_abort_equalizer :
  cover property (@(posedge clk) disable iff (!rst_n) (abort_start & eq_busy) != '0);
  c_abort_writer :
  cover property (@(posedge clk) disable iff (!rst_n) (abort_start & wr_busy) != '0);

  // report ring
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full);

endmodule

bind ykp_ul_top ykp_ul_tb_cover u_tb_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .item_fire      (issue.fire),
    .item           (issue.item),
    .abort          (ctl.abort),
    .rd_busy        (ctl.rd_busy),
    .chest_busy     (ctl.chest_busy),
    .mmse_busy      (ctl.mmse_busy),
    .eq_busy        (ctl.eq_busy),
    .wr_busy        (ctl.wr_busy),
    .rring_log2     (ctl.rring_log2),
    .rring_rd       (ctl.rring_rd),
    .rring_wr       (ctl.rring_wr),
    .fetch_rsp_valid(fetch.rsp_valid),
    .fetch_rsp_error(fetch.rsp_error),
    .desc_error     (evt.desc_error),
    .alloc_error    (evt.alloc_error),
    .read_error     (evt.read_error),
    .write_error    (evt.write_error),
    .report_error   (evt.report_error),
    .dropped        (evt.dropped),
    .expired        (evt.expired)
);
