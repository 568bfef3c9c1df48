module ykp_ul_top (
    input logic clk,
    input logic rst_n,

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
    output logic [127:0] m_axi_wdata,
    output logic [15:0] m_axi_wstrb,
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
    input logic [127:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    output logic [1:0] irq
);

  ykp_ul_fetch_if fetch ();
  ykp_ul_desc_if desc ();
  ykp_ul_alloc_if alloc ();
  ykp_ul_item_if issue ();
  ykp_ul_note_if bypass ();
  ykp_ul_ctl_if ctl ();
  ykp_ul_evt_if evt ();
  ykp_ul_beat_if grid_dmrs ();
  ykp_ul_beat_if grid_data ();
  ykp_ul_rdstat_if rdstat ();
  ykp_ul_ref_if refseq ();
  ykp_ul_chan_if channel ();
  ykp_ul_weight_if weights ();
  ykp_ul_slope_if slope ();
  ykp_ul_est_if figures ();
  ykp_ul_gain_if gains ();
  ykp_ul_out_if out ();

  // host and queues
  ykp_ul_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .prdata(s_apb_prdata),
      .pready(s_apb_pready),
      .pslverr(s_apb_pslverr),
      .fetch(fetch.host),
      .desc(desc.host),
      .alloc(alloc.host),
      .ctl(ctl.host),
      .evt(evt.host),
      .irq(irq)
  );

  // scheduler
  ykp_ul_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc.sched),
      .alloc(alloc.sched),
      .item (issue.sched),
      .note (bypass.sched),
      .ctl  (ctl.sched)
  );

  // grid reader
  ykp_ul_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock(m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arqos(m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .fetch(fetch.rd),
      .item(issue.rd),
      .dmrs(grid_dmrs.src),
      .data(grid_data.src),
      .rdstat(rdstat.rd),
      .ctl(ctl.rd)
  );

  // reference generator
  ykp_ul_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .item(issue.refgen),
      .refseq(refseq.refgen),
      .ctl(ctl.refgen)
  );

  // channel estimator
  ykp_ul_chest u_chest (
      .clk(clk),
      .rst_n(rst_n),
      .item(issue.chest),
      .dmrs(grid_dmrs.dst),
      .refseq(refseq.chest),
      .chan(channel.chest),
      .slope(slope.chest),
      .est(figures.chest),
      .ctl(ctl.chest)
  );

  // weight unit
  ykp_ul_mmse u_mmse (
      .clk(clk),
      .rst_n(rst_n),
      .item(issue.mmse),
      .chan(channel.mmse),
      .weight(weights.mmse),
      .gain(gains.mmse),
      .ctl(ctl.mmse)
  );

  // equalizer
  ykp_ul_eq u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .item(issue.eq),
      .data(grid_data.dst),
      .weight(weights.eq),
      .slope(slope.eq),
      .out(out.eq),
      .ctl(ctl.eq)
  );

  // writer
  ykp_ul_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock(m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awqos(m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .item(issue.wr),
      .note(bypass.wr),
      .out(out.wr),
      .est(figures.wr),
      .gain(gains.wr),
      .rdstat(rdstat.wr),
      .ctl(ctl.wr),
      .evt(evt.wr)
  );

endmodule
