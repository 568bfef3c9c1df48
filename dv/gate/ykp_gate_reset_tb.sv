module ykp_gate_reset_tb;

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckedCycles = 256;
  localparam int unsigned NumLanes = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NumLanes-1:0] lane_tready;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic [31:0] s_apb_prdata;
  logic m_axi_awvalid;
  logic m_axi_wvalid;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [1:0] irq;

  always #6.25 clk = ~clk;

  // idle inputs
  ykp_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lane0_tvalid(1'b0),
      .s_lane0_tready(lane_tready[0]),
      .s_lane0_tdata ('0),
      .s_lane0_tuser ('0),
      .s_lane1_tvalid(1'b0),
      .s_lane1_tready(lane_tready[1]),
      .s_lane1_tdata ('0),
      .s_lane1_tuser ('0),
      .s_lane2_tvalid(1'b0),
      .s_lane2_tready(lane_tready[2]),
      .s_lane2_tdata ('0),
      .s_lane2_tuser ('0),
      .s_lane3_tvalid(1'b0),
      .s_lane3_tready(lane_tready[3]),
      .s_lane3_tdata ('0),
      .s_lane3_tuser ('0),
      .s_apb_psel    (1'b0),
      .s_apb_penable (1'b0),
      .s_apb_pwrite  (1'b0),
      .s_apb_paddr   ('0),
      .s_apb_pwdata  ('0),
      .s_apb_pstrb   ('0),
      .s_apb_pprot   ('0),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awlock  (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awqos   (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     ('0),
      .m_axi_bresp   ('0),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arlock  (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arqos   (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     ('0),
      .m_axi_rdata   ('0),
      .m_axi_rresp   ('0),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  // handshake and interrupt outputs
  logic [NumLanes+9:0] controls;
  assign controls = {
    lane_tready,
    s_apb_pready,
    s_apb_pslverr,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  int unsigned unknown_cycles;

  task automatic check_controls(string phase, int unsigned cycle);
    if ($isunknown(controls)) begin
      unknown_cycles++;
      if (unknown_cycles <= 8) $error("%s cycle %0d: unknown control outputs %b", phase, cycle, controls);
    end
  endtask

  // every register of the netlist starts unknown, and the controls must be known from the second
  // half of the reset on
  initial begin
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle >= ResetCycles / 2) check_controls("reset", cycle);
    end
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CheckedCycles; cycle++) begin
      @(posedge clk);
      #1;
      check_controls("after reset", cycle);
    end
    if (unknown_cycles == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
