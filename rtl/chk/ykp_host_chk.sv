module ykp_host_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic [31:0] apb_prdata,

    input logic [ 0:0] axi_arid,
    input logic [39:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 0:0] axi_rid,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic [ 1:0] irq,

    input logic [NumCells-1:0] fetch_taken,
    input logic [NumCells-1:0] read_pending,
    input logic [NumCells-1:0] arm_valid,
    input logic [NumCells-1:0] arm_ready,
    input logic [NumCells-1:0] aborting,

    input logic    host_rec_valid,
    input logic    host_rec_ready,
    input cell_t   host_rec_cell,
    input record_t host_rec
);

  // apb
  ap_pready_reset :
  assert property (@(posedge clk) apb_pready == rst_n);

  ap_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  ap_prdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_psel |=> apb_prdata == '0);

  // reset state of the outputs
  ap_reset_outputs :
  assert property (@(posedge clk) !rst_n |=> !axi_arvalid && !axi_rready && irq == '0);

  // read address channel
  ap_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arid
  ));

  ap_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arlen == 8'(DescBeats - 1) && axi_arsize == 3'd3 && axi_arburst == 2'b01
      && axi_araddr[7:0] == '0);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    ap_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) fetch_taken[c] |-> !read_pending[c]);

    ap_arm_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        arm_valid[c] && !arm_ready[c] |=> arm_valid[c] || aborting[c]);
  end

  ap_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && axi_rready |-> read_pending[axi_rid]);

  // error record handshake
  ap_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rec_valid && !host_rec_ready |=> host_rec_valid && $stable(
      host_rec
  ) && $stable(
      host_rec_cell
  ));

  ap_rec_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rec_valid |-> host_rec.rec_type == RecDescError);

endmodule

bind ykp_host ykp_host_chk u_chk (.*);
