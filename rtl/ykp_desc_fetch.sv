module ykp_desc_fetch
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NumCells-1:0]               fetch_req,
    input  logic [NumCells-1:0][AxiAddrW-1:0] fetch_addr,
    output logic [NumCells-1:0]               fetch_taken,

    output logic [NumCells-1:0] beat_valid,
    output logic [AxiDataW-1:0] beat_data,
    output logic                beat_error,
    output logic                beat_last,
    output logic [NumCells-1:0] read_pending,

    output logic [  AxiIdW-1:0] axi_arid,
    output logic [AxiAddrW-1:0] axi_araddr,
    output logic [         7:0] axi_arlen,
    output logic [         2:0] axi_arsize,
    output logic [         1:0] axi_arburst,
    output logic                axi_arlock,
    output logic [         3:0] axi_arcache,
    output logic [         2:0] axi_arprot,
    output logic [         3:0] axi_arqos,
    output logic                axi_arvalid,
    input  logic                axi_arready,
    input  logic [  AxiIdW-1:0] axi_rid,
    input  logic [AxiDataW-1:0] axi_rdata,
    input  logic [         1:0] axi_rresp,
    input  logic                axi_rlast,
    input  logic                axi_rvalid,
    output logic                axi_rready
);

  localparam logic [7:0] BurstLen = 8'(DescBeats - 1);
  localparam logic [2:0] BeatSize = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;

  logic ar_free;
  logic grant_valid;
  cell_t grant_cell;
  cell_t last_grant_q;
  logic arvalid_q;
  cell_t arid_q;
  logic [AxiAddrW-1:0] araddr_q;

  logic rready_q;
  logic r_valid_q;
  cell_t r_cell_q;
  logic [AxiDataW-1:0] r_data_q;
  logic r_error_q;
  logic r_last_q;
  logic [NumCells-1:0] pending_q;

  // round robin over the cells
  always_comb begin
    grant_valid = |fetch_req;
    grant_cell  = last_grant_q;
    if (fetch_req[~last_grant_q]) begin
      grant_cell = ~last_grant_q;
    end
  end

  assign ar_free = !arvalid_q || axi_arready;

  always_comb begin
    fetch_taken = '0;
    if (ar_free && grant_valid) begin
      fetch_taken[grant_cell] = 1'b1;
    end
  end

  // address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid_q    <= 1'b0;
      arid_q       <= '0;
      last_grant_q <= '0;
    end else if (ar_free) begin
      arvalid_q <= grant_valid;
      if (grant_valid) begin
        arid_q       <= grant_cell;
        last_grant_q <= grant_cell;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_free && grant_valid) begin
      araddr_q <= fetch_addr[grant_cell];
    end
  end

  assign axi_arid = AxiIdW'(arid_q);
  assign axi_araddr = araddr_q;
  assign axi_arlen = BurstLen;
  assign axi_arsize = BeatSize;
  assign axi_arburst = BurstIncr;
  assign axi_arlock = 1'b0;
  assign axi_arcache = CacheModifiable;
  assign axi_arprot = 3'b000;
  assign axi_arqos = 4'd0;
  assign axi_arvalid = arvalid_q;

  // read data register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_cell_q  <= '0;
      r_error_q <= 1'b0;
      r_last_q  <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= axi_rvalid && rready_q;
      r_cell_q  <= cell_t'(axi_rid);
      r_error_q <= axi_rresp != RespOkay;
      r_last_q  <= axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    r_data_q <= axi_rdata;
  end

  assign axi_rready = rready_q;

  // outstanding reads, one per cell
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_q[c] <= 1'b0;
      end else if (fetch_taken[c]) begin
        pending_q[c] <= 1'b1;
      end else if (beat_valid[c] && r_last_q) begin
        pending_q[c] <= 1'b0;
      end
    end

    assign beat_valid[c] = r_valid_q && r_cell_q == cell_t'(c) && pending_q[c];
  end

  assign beat_data = r_data_q;
  assign beat_error = r_error_q;
  assign beat_last = r_last_q;
  assign read_pending = pending_q;

endmodule
