module ykp_top (
    input logic clk,
    input logic rst_n,

    input logic s_lane0_tvalid,
    output logic s_lane0_tready,
    input logic [31:0] s_lane0_tdata,
    input logic [3:0] s_lane0_tuser,
    input logic s_lane1_tvalid,
    output logic s_lane1_tready,
    input logic [31:0] s_lane1_tdata,
    input logic [3:0] s_lane1_tuser,
    input logic s_lane2_tvalid,
    output logic s_lane2_tready,
    input logic [31:0] s_lane2_tdata,
    input logic [3:0] s_lane2_tuser,
    input logic s_lane3_tvalid,
    output logic s_lane3_tready,
    input logic [31:0] s_lane3_tdata,
    input logic [3:0] s_lane3_tuser,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic s_apb_pready,
    output logic s_apb_pslverr,

    output logic [0:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [7:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [0:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [0:0] m_axi_arid,
    output logic [39:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [0:0] m_axi_rid,
    input logic [63:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    output logic [1:0] irq
);

  // lanes
  logic [3:0] lane_tvalid;
  logic [3:0] lane_tready;
  logic [3:0][31:0] lane_tdata;
  logic [3:0][3:0] lane_tuser;

  assign lane_tvalid = {s_lane3_tvalid, s_lane2_tvalid, s_lane1_tvalid, s_lane0_tvalid};
  assign lane_tdata = {s_lane3_tdata, s_lane2_tdata, s_lane1_tdata, s_lane0_tdata};
  assign lane_tuser = {s_lane3_tuser, s_lane2_tuser, s_lane1_tuser, s_lane0_tuser};
  assign s_lane0_tready = lane_tready[0];
  assign s_lane1_tready = lane_tready[1];
  assign s_lane2_tready = lane_tready[2];
  assign s_lane3_tready = lane_tready[3];

  // unit links
  ykp_arm_if arm ();
  ykp_fe_stat_if fe_stat ();
  ykp_half_if half ();
  ykp_cap_wr_if cap_wr ();
  ykp_smem_port_if fft_port0 ();
  ykp_smem_port_if fft_port1 ();
  ykp_smem_port_if corr_port ();
  ykp_fft_job_if fft_job ();
  ykp_fft_done_if fft_done ();
  ykp_fft_stat_if fft_stat ();
  ykp_cap_evt_if cap_evt ();
  ykp_item_if work_item ();
  ykp_root_if root ();
  ykp_pdp_done_if pdp_done ();
  ykp_pdp_rd_if pdp_rd ();
  ykp_release_if recycle ();
  ykp_rec_if rec ();
  ykp_slot_if slot ();
  ykp_rpt_ctl_if rpt_ctl ();
  ykp_sched_ctl_if sched_ctl ();

  // host and queues
  ykp_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(s_apb_psel),
      .apb_penable(s_apb_penable),
      .apb_pwrite(s_apb_pwrite),
      .apb_paddr(s_apb_paddr),
      .apb_pwdata(s_apb_pwdata),
      .apb_pstrb(s_apb_pstrb),
      .apb_pprot(s_apb_pprot),
      .apb_prdata(s_apb_prdata),
      .apb_pready(s_apb_pready),
      .apb_pslverr(s_apb_pslverr),
      .axi_arid(m_axi_arid),
      .axi_araddr(m_axi_araddr),
      .axi_arlen(m_axi_arlen),
      .axi_arsize(m_axi_arsize),
      .axi_arburst(m_axi_arburst),
      .axi_arlock(m_axi_arlock),
      .axi_arcache(m_axi_arcache),
      .axi_arprot(m_axi_arprot),
      .axi_arqos(m_axi_arqos),
      .axi_arvalid(m_axi_arvalid),
      .axi_arready(m_axi_arready),
      .axi_rid(m_axi_rid),
      .axi_rdata(m_axi_rdata),
      .axi_rresp(m_axi_rresp),
      .axi_rlast(m_axi_rlast),
      .axi_rvalid(m_axi_rvalid),
      .axi_rready(m_axi_rready),
      .irq(irq),
      .arm(arm.host),
      .stat(fe_stat.host),
      .fft_stat(fft_stat.host),
      .slot(slot.host),
      .slot_release(recycle.host),
      .rec(rec.host),
      .rpt(rpt_ctl.host),
      .sched(sched_ctl.host)
  );

  // front end
  ykp_fe u_fe (
      .clk(clk),
      .rst_n(rst_n),
      .lane_tvalid(lane_tvalid),
      .lane_tready(lane_tready),
      .lane_tdata(lane_tdata),
      .lane_tuser(lane_tuser),
      .arm(arm.fe),
      .stat(fe_stat.fe),
      .half(half.fe),
      .cap_wr(cap_wr.fe),
      .fft_job(fft_job.fe),
      .cap_evt(cap_evt.fe)
  );

  // sample memory
  ykp_smem u_smem (
      .clk(clk),
      .rst_n(rst_n),
      .half(half.smem),
      .cap_wr(cap_wr.smem),
      .fft_port0(fft_port0.slave),
      .fft_port1(fft_port1.slave),
      .corr_port(corr_port.slave)
  );

  // forward FFT
  ykp_fft u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .job  (fft_job.fft),
      .done (fft_done.fft),
      .half (half.fft),
      .port0(fft_port0.master),
      .port1(fft_port1.master),
      .stat (fft_stat.fft)
  );

  // scheduler
  ykp_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cap_evt(cap_evt.sched),
      .fft_done(fft_done.sched),
      .half(half.sched),
      .item(work_item.sched),
      .recycle(recycle.sched),
      .slot(slot.sched),
      .ctl(sched_ctl.sched)
  );

  // root generator
  ykp_rootgen u_rootgen (
      .clk  (clk),
      .rst_n(rst_n),
      .root (root.gen)
  );

  // correlator
  ykp_corr u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .item(work_item.corr),
      .smem(corr_port.master),
      .root(root.corr),
      .done(pdp_done.corr),
      .pdp_rd(pdp_rd.pdp)
  );

  // detector
  ykp_det u_det (
      .clk(clk),
      .rst_n(rst_n),
      .done(pdp_done.det),
      .pdp_rd(pdp_rd.det),
      .slot(slot.reader),
      .releases(recycle.det),
      .rec(rec.det)
  );

  // report writer
  ykp_rpt u_rpt (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec.rpt),
      .ctl(rpt_ctl.rpt),
      .axi_awid(m_axi_awid),
      .axi_awaddr(m_axi_awaddr),
      .axi_awlen(m_axi_awlen),
      .axi_awsize(m_axi_awsize),
      .axi_awburst(m_axi_awburst),
      .axi_awlock(m_axi_awlock),
      .axi_awcache(m_axi_awcache),
      .axi_awprot(m_axi_awprot),
      .axi_awqos(m_axi_awqos),
      .axi_awvalid(m_axi_awvalid),
      .axi_awready(m_axi_awready),
      .axi_wdata(m_axi_wdata),
      .axi_wstrb(m_axi_wstrb),
      .axi_wlast(m_axi_wlast),
      .axi_wvalid(m_axi_wvalid),
      .axi_wready(m_axi_wready),
      .axi_bid(m_axi_bid),
      .axi_bresp(m_axi_bresp),
      .axi_bvalid(m_axi_bvalid),
      .axi_bready(m_axi_bready)
  );

endmodule
