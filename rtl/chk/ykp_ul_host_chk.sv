module ykp_ul_host_chk
  import ykp_ul_pkg::*;
#(
    parameter int unsigned NumCounters = 8
) (
    input logic clk,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic [NumCells-1:0] irq,

    input logic req_valid,
    input logic req_ready,
    input addr_t req_addr,
    input logic [FetchBeatsW-1:0] req_beats,
    input cell_t req_cell,
    input logic [NumCells-1:0][NumDescSlots-1:0] slot_used,
    input logic [NumCells-1:0][DescSlotW-1:0] fetch_slot,

    input logic desc_valid,
    input logic desc_ready,
    input cell_t desc_cell,
    input logic [DescSlotW-1:0] desc_slot,
    input logic [RingIdxW-1:0] desc_index,

    input logic alloc_req_valid,
    input logic alloc_rsp_valid,

    input logic [NumCells-1:0] abort,
    input logic [NumCells-1:0] abort_done,
    input logic [NumCells-1:0] units_busy,
    input logic [NumCells-1:0] fetch_busy,
    input logic [NumCells-1:0][IrqW-1:0] irq_status,
    input logic [NumCells-1:0][IrqW-1:0] irq_enable,
    input logic [NumCells-1:0][NumCounters-1:0][CountW-1:0] counter,
    input logic [NumCells-1:0][NumCounters-1:0] counter_event,
    input logic [NumCells-1:0][NumCounters-1:0] counter_clear
);


  // counters are predicted from the cycle before, which must be out of reset
  logic running_q;
  logic [NumCells-1:0][NumCounters-1:0][CountW-1:0] expected_q;

  always_ff @(posedge clk) running_q <= rst_n;

  // apb
  ap_pready_reset :
  assert property (@(posedge clk) pready == rst_n);

  ap_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  // outputs out of reset
  ap_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !req_valid && !desc_valid && irq == '0);

  // fetch requests
  ap_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ) && $stable(
      req_cell
  ));

  ap_req_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> slot_used[req_cell][fetch_slot[req_cell]]);

  ap_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_beats != '0 && req_beats <= FetchBeatsW'(MaxFetchBeats));

  // descriptor handoff
  ap_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_cell
  ) && $stable(
      desc_slot
  ) && $stable(
      desc_index
  ));

  ap_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> slot_used[desc_cell][desc_slot]);

  // allocation lookup latency
  ap_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_req_valid |-> ##2 alloc_rsp_valid);

  ap_lookup_only :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_req_valid |-> ##2 !alloc_rsp_valid);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    // abort completes only with the cell idle everywhere
    ap_abort_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_done[c] |-> abort[c] && !units_busy[c] && !fetch_busy[c]);

    ap_abort_held :
    assert property (@(posedge clk) disable iff (!rst_n) abort[c] && !abort_done[c] |=> abort[c]);

    // no new fetch request of an aborting cell
    logic abort_before_q;
    logic request_before_q;

    always_ff @(posedge clk) begin
      abort_before_q   <= abort[c];
      request_before_q <= req_valid && req_cell == cell_t'(c);
    end

    ap_abort_no_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort[c] && abort_before_q && req_valid && req_cell == cell_t'(c) |-> request_before_q);

    // counters saturate, and an event in the clearing cycle is counted
    for (genvar k = 0; k < NumCounters; k++) begin : g_counter
      always_ff @(posedge clk) begin
        if (counter_clear[c][k]) expected_q[c][k] <= CountW'(counter_event[c][k]);
        else if (counter_event[c][k] && counter[c][k] != '1)
          expected_q[c][k] <= counter[c][k] + 1'b1;
        else expected_q[c][k] <= counter[c][k];
      end

      ap_counter :
      assert property (@(posedge clk) disable iff (!rst_n) running_q |-> counter[c][k] == expected_q[c][k]);
    end

    ap_irq_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq[c] == |(irq_status[c] & irq_enable[c]));
  end

endmodule

bind ykp_ul_host ykp_ul_host_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq            (irq),
    .req_valid      (fetch.req_valid),
    .req_ready      (fetch.req_ready),
    .req_addr       (fetch.req_addr),
    .req_beats      (fetch.req_beats),
    .req_cell       (fetch.req_cell),
    .slot_used      (u_fetch.slot_used_q),
    .fetch_slot     ({u_fetch.desc_q[1].slot, u_fetch.desc_q[0].slot}),
    .desc_valid     (desc.valid),
    .desc_ready     (desc.ready),
    .desc_cell      (desc.cell_id),
    .desc_slot      (desc.desc_slot),
    .desc_index     (desc.desc_index),
    .alloc_req_valid(alloc.req_valid),
    .alloc_rsp_valid(alloc.rsp_valid),
    .abort          (abort),
    .abort_done     (abort_done),
    .units_busy     (units_busy),
    .fetch_busy     (fetch_busy),
    .irq_status     (u_regs.irq_status_q),
    .irq_enable     (u_regs.irq_enable_q),
    .counter        (u_regs.counter_q),
    .counter_event  ({u_regs.g_cell[1].counter_event, u_regs.g_cell[0].counter_event}),
    .counter_clear  ({u_regs.g_cell[1].write_hit[24:17], u_regs.g_cell[0].write_hit[24:17]})
);
