// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb;

  import ykp_tb_pkg::*;

  localparam int unsigned NumLanes = 4;
  localparam logic [11:0] CellBase[NumCells] = '{12'h100, 12'h200};

  // register offsets within a cell block
  localparam logic [11:0] RegCtrl = 12'h00;
  localparam logic [11:0] RegStatus = 12'h04;
  localparam logic [11:0] RegIrqStatus = 12'h08;
  localparam logic [11:0] RegIrqEnable = 12'h0C;
  localparam logic [11:0] RegDringBaseLo = 12'h10;
  localparam logic [11:0] RegDringBaseHi = 12'h14;
  localparam logic [11:0] RegDringLog2 = 12'h18;
  localparam logic [11:0] RegDringProd = 12'h1C;
  localparam logic [11:0] RegDringCons = 12'h20;
  localparam logic [11:0] RegRringBaseLo = 12'h24;
  localparam logic [11:0] RegRringBaseHi = 12'h28;
  localparam logic [11:0] RegRringLog2 = 12'h2C;
  localparam logic [11:0] RegRringWr = 12'h30;
  localparam logic [11:0] RegRringRd = 12'h34;
  localparam logic [11:0] RegSubframe = 12'h50;
  localparam logic [11:0] RegCntDropped = 12'h54;
  localparam logic [11:0] RegCntDescError = 12'h5C;
  localparam logic [11:0] RegCntStreamError = 12'h64;
  localparam logic [11:0] RegLastCell = 12'h70;
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegLaneErrors = 12'h010;
  localparam logic [31:0] IdValue = 32'h594B_5001;
  localparam logic [11:0] MisalignedAddresses[4] = '{12'h001, 12'h102, 12'h203, 12'h13B};
  localparam string DumpNames[13] = '{
      "CTRL",
      "STATUS",
      "IRQ_STATUS",
      "DRING_CONS",
      "RRING_WR",
      "RRING_RD",
      "SUBFRAME",
      "DROPPED",
      "OVERRUN",
      "DESC_ERROR",
      "RPT_ERROR",
      "STREAM_ERROR",
      "EXPIRED"
  };
  localparam logic [11:0] DumpOffsets[13] = '{
      12'h00,
      12'h04,
      12'h08,
      12'h20,
      12'h30,
      12'h34,
      12'h50,
      12'h54,
      12'h58,
      12'h5C,
      12'h60,
      12'h64,
      12'h68
  };

  // clock and reset
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  logic reset_clocked;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    reset_clocked = 1'b0;
  end

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // outputs are checked in reset once the reset has been clocked in
  always @(posedge clk) reset_clocked <= !rst_n;

  // lanes
  logic [NumLanes-1:0] lane_tvalid;
  logic [NumLanes-1:0] lane_tready;
  logic [NumLanes-1:0][31:0] lane_tdata;
  logic [NumLanes-1:0][3:0] lane_tuser;

  // beats taken by the block
  longint unsigned beats_taken[NumLanes];

  initial for (int lane = 0; lane < NumLanes; lane++) beats_taken[lane] = 0;

  always @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++)
    if (rst_n && lane_tvalid[lane] && lane_tready[lane]) beats_taken[lane] <= beats_taken[lane] + 1;
  end

  // apb
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // axi
  logic [0:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic [3:0] axi_arqos;
  logic axi_arvalid;
  logic axi_arready;
  logic [0:0] axi_rid;
  logic [63:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic [0:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic [3:0] axi_awqos;
  logic axi_awvalid;
  logic axi_awready;
  logic [63:0] axi_wdata;
  logic [7:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [0:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  logic [NumCells-1:0] irq;

  ykp_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lane0_tvalid(lane_tvalid[0]),
      .s_lane0_tready(lane_tready[0]),
      .s_lane0_tdata (lane_tdata[0]),
      .s_lane0_tuser (lane_tuser[0]),
      .s_lane1_tvalid(lane_tvalid[1]),
      .s_lane1_tready(lane_tready[1]),
      .s_lane1_tdata (lane_tdata[1]),
      .s_lane1_tuser (lane_tuser[1]),
      .s_lane2_tvalid(lane_tvalid[2]),
      .s_lane2_tready(lane_tready[2]),
      .s_lane2_tdata (lane_tdata[2]),
      .s_lane2_tuser (lane_tuser[2]),
      .s_lane3_tvalid(lane_tvalid[3]),
      .s_lane3_tready(lane_tready[3]),
      .s_lane3_tdata (lane_tdata[3]),
      .s_lane3_tuser (lane_tuser[3]),
      .s_apb_psel    (apb_psel),
      .s_apb_penable (apb_penable),
      .s_apb_pwrite  (apb_pwrite),
      .s_apb_paddr   (apb_paddr),
      .s_apb_pwdata  (apb_pwdata),
      .s_apb_pstrb   (apb_pstrb),
      .s_apb_pprot   (apb_pprot),
      .s_apb_prdata  (apb_prdata),
      .s_apb_pready  (apb_pready),
      .s_apb_pslverr (apb_pslverr),
      .m_axi_arid    (axi_arid),
      .m_axi_araddr  (axi_araddr),
      .m_axi_arlen   (axi_arlen),
      .m_axi_arsize  (axi_arsize),
      .m_axi_arburst (axi_arburst),
      .m_axi_arlock  (axi_arlock),
      .m_axi_arcache (axi_arcache),
      .m_axi_arprot  (axi_arprot),
      .m_axi_arqos   (axi_arqos),
      .m_axi_arvalid (axi_arvalid),
      .m_axi_arready (axi_arready),
      .m_axi_rid     (axi_rid),
      .m_axi_rdata   (axi_rdata),
      .m_axi_rresp   (axi_rresp),
      .m_axi_rlast   (axi_rlast),
      .m_axi_rvalid  (axi_rvalid),
      .m_axi_rready  (axi_rready),
      .m_axi_awid    (axi_awid),
      .m_axi_awaddr  (axi_awaddr),
      .m_axi_awlen   (axi_awlen),
      .m_axi_awsize  (axi_awsize),
      .m_axi_awburst (axi_awburst),
      .m_axi_awlock  (axi_awlock),
      .m_axi_awcache (axi_awcache),
      .m_axi_awprot  (axi_awprot),
      .m_axi_awqos   (axi_awqos),
      .m_axi_awvalid (axi_awvalid),
      .m_axi_awready (axi_awready),
      .m_axi_wdata   (axi_wdata),
      .m_axi_wstrb   (axi_wstrb),
      .m_axi_wlast   (axi_wlast),
      .m_axi_wvalid  (axi_wvalid),
      .m_axi_wready  (axi_wready),
      .m_axi_bid     (axi_bid),
      .m_axi_bresp   (axi_bresp),
      .m_axi_bvalid  (axi_bvalid),
      .m_axi_bready  (axi_bready),
      .irq           (irq)
  );

  ykp_tb_radio #(
      .NumLanes(NumLanes)
  ) u_radio (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(lane_tvalid),
      .tdata (lane_tdata),
      .tuser (lane_tuser),
      .tready(lane_tready)
  );

  ykp_tb_apb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  ykp_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .bvalid (axi_bvalid),
      .bready (axi_bready)
  );

  ykp_tb_axi_chk u_axi_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .arlock (axi_arlock),
      .arcache(axi_arcache),
      .arprot (axi_arprot),
      .arqos  (axi_arqos),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .awlock (axi_awlock),
      .awcache(axi_awcache),
      .awprot (axi_awprot),
      .awqos  (axi_awqos),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .bvalid (axi_bvalid),
      .bready (axi_bready)
  );

  ykp_tb_rec_mon u_mon (
      .clk    (clk),
      .rst_n  (rst_n),
      .cycle  (cycle),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata  (axi_wdata),
      .wlast  (axi_wlast),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .bvalid (axi_bvalid),
      .bready (axi_bready)
  );

  ykp_tb_watchdog u_watchdog (
      .clk  (clk),
      .cycle(cycle)
  );

  // report rings, errors, resets and interrupts
  ykp_tb_errors u_errors ();

  // transform backlog made inside the bench
  ykp_tb_overrun u_overrun ();

  // irq is low in reset
  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |-> irq == '0)
  else check_fail("irq high in reset");

  // run settings
  string test_name;
  string case_dir;
  int unsigned seed;
  int unsigned poll_interval;
  longint unsigned reset_after;
  longint unsigned cycles_limit;
  bit verbose;

  // host script
  typedef enum {
    CmdWrite,
    CmdRead,
    CmdStream,
    CmdWait,
    CmdAbort,
    CmdAbortQueued,
    CmdAbortRunning,
    CmdRing
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e kind;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    longint unsigned count;
    int line;
  } cmd_t;

  cmd_t script[$];

  // software state of the report rings
  bit ring_used[NumCells];
  logic [15:0] ring_read[NumCells];
  logic [31:0] rring_lo[NumCells];
  logic [31:0] rring_hi[NumCells];
  bit cnt_dropped_written[NumCells];

  // thread control
  bit stop_threads;
  bit poll_running;
  bit script_running;

  function automatic bit register_mapped(logic [11:0] address);
    if (address[1:0] != 2'b00) return 0;
    if (address == RegId) return 1;
    if (address >= RegLaneErrors && address < RegLaneErrors + 12'h10) return 1;
    for (int c = 0; c < NumCells; c++) begin
      if (address >= CellBase[c] && address <= CellBase[c] + RegLastCell) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned ring_size(int cell_id);
    int unsigned log2 = scoreboard.rring_log2[cell_id];
    return 1 << (log2 > 12 ? 12 : log2);
  endfunction

  // apb access with the pslverr that the register map gives
  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobes = 4'hF);
    logic error;
    u_host.write(address, data, strobes, error);
    track_write(address, data, strobes);
    if (rst_n) begin
      check_equal($sformatf("pslverr of write to 0x%03h", address), error, !register_mapped(address
                  ));
    end
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    u_host.read(address, data, error);
    if (rst_n) begin
      check_equal($sformatf("pslverr of read of 0x%03h", address), error, !register_mapped(address
                  ));
    end
  endtask

  task automatic reg_expect(input logic [11:0] address, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    reg_read(address, data);
    check_equal($sformatf("read of 0x%03h%s%s", address, what == "" ? "" : " ", what), data & mask,
                expected & mask);
  endtask

  // the scoreboard follows the report ring registers
  function automatic void track_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobes);
    logic [31:0] merged;
    for (int c = 0; c < NumCells; c++) begin
      if (address == CellBase[c] + RegRringBaseLo || address == CellBase[c] + RegRringBaseHi ||
          address == CellBase[c] + RegRringLog2) begin
        merged = 0;
        for (int b = 0; b < 4; b++) if (strobes[b]) merged[8*b+:8] = data[8*b+:8];
        if (address == CellBase[c] + RegRringBaseLo) rring_lo[c] = merged & 32'hFFFF_FFE0;
        if (address == CellBase[c] + RegRringBaseHi) rring_hi[c] = merged & 32'h0000_00FF;
        if (address == CellBase[c] + RegRringLog2) scoreboard.rring_log2[c] = merged[3:0];
        scoreboard.rring_base[c] = {rring_hi[c][7:0], rring_lo[c]};
        ring_used[c] = 1;
      end
      if (address == CellBase[c] + RegRringRd) ring_read[c] = data[15:0];
      if (address == CellBase[c] + RegCntDropped) cnt_dropped_written[c] = 1;
    end
  endfunction

  task automatic apply_reset(int unsigned length);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_cycles(longint unsigned count);
    for (longint unsigned k = 0; k < count && !stop_threads; k++) @(posedge clk);
  endtask

  // apb.txt
  function automatic bit load_script(string path);
    int fd;
    int fields;
    string text;
    string keyword;
    cmd_t command;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    longint unsigned count;
    int line_number = 0;
    script.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line_number++;
      keyword = "";
      fields  = $sscanf(text, "%s", keyword);
      if (fields < 1 || keyword.len() == 0 || keyword[0] == "#") continue;
      command.line = line_number;
      command.address = 0;
      command.data = 0;
      command.mask = 0;
      command.count = 0;
      if (keyword == "W") begin
        command.kind = CmdWrite;
        fields = $sscanf(text, "W %h %h", address, data) == 2 ? 1 : 0;
        command.address = address;
        command.data = data;
      end else if (keyword == "R") begin
        command.kind = CmdRead;
        fields = $sscanf(text, "R %h %h %h", address, data, mask) == 3 ? 1 : 0;
        command.address = address;
        command.data = data;
        command.mask = mask;
      end else if (keyword == "STREAM") begin
        command.kind = CmdStream;
        fields = 1;
      end else if (keyword == "WAIT") begin
        command.kind = CmdWait;
        fields = $sscanf(text, "WAIT %d", count) == 1 ? 1 : 0;
        command.count = count;
      end else if (keyword == "ABORT") begin
        // ABORT cell timeout: abort once the cell has reads, writes and an item in flight
        command.kind = CmdAbort;
        fields = $sscanf(text, "ABORT %d %d", address, count) == 2 ? 1 : 0;
        command.address = address;
        command.count = count;
      end else if (keyword == "ABORTQ") begin
        // ABORTQ cell timeout: abort once a transform job of the cell waits behind the other cell's
        command.kind = CmdAbortQueued;
        fields = $sscanf(text, "ABORTQ %d %d", address, count) == 2 ? 1 : 0;
        command.address = address;
        command.count = count;
      end else if (keyword == "ABORTR") begin
        // ABORTR cell timeout: abort as the transform starts a job of the cell
        command.kind = CmdAbortRunning;
        fields = $sscanf(text, "ABORTR %d %d", address, count) == 2 ? 1 : 0;
        command.address = address;
        command.count = count;
      end else if (keyword == "RING") begin
        // RING cell base log2 first count: new descriptor ring after an abort
        logic [39:0] base;
        int unsigned log2;
        int unsigned first;
        command.kind = CmdRing;
        fields = $sscanf(text, "RING %d %h %d %d %d", address, base, log2, first, count) == 5 ? 1 :
            0;
        command.address = address;
        command.data = base[39:8];
        command.mask = {first[15:0], log2[15:0]};
        command.count = count;
      end else begin
        fields = 0;
      end
      if (fields != 1) begin
        check_fail($sformatf("%s line %0d: cannot parse '%s'", path, line_number, text));
        $fclose(fd);
        return 0;
      end
      script.push_back(command);
    end
    $fclose(fd);
    return 1;
  endfunction

  // run.txt
  function automatic bit load_run(string path);
    int fd;
    int fields;
    string text;
    string keyword;
    longint unsigned value;
    int cell_id;
    int unsigned subframe;
    longint unsigned beat;
    logic [39:0] address;
    logic [1:0] resp;
    int line_number = 0;
    bit have_cycles = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line_number++;
      keyword = "";
      fields  = $sscanf(text, "%s", keyword);
      if (fields < 1 || keyword.len() == 0 || keyword[0] == "#") continue;
      if (keyword == "CYCLES") begin
        fields = $sscanf(text, "CYCLES %d", value) == 1;
        cycles_limit = value;
        have_cycles = 1;
      end else if (keyword == "PERF") begin
        fields = u_dut.u_perf_mon.add_config(text);
      end else if (keyword == "LATENCY_BOUND") begin
        fields = $sscanf(text, "LATENCY_BOUND %d", value) == 1;
        scoreboard.latency_bound = value;
      end else if (keyword == "ORDER") begin
        fields = $sscanf(text, "ORDER %s", keyword) == 1 && keyword == "FREE";
        scoreboard.free_order = 1;
      end else if (keyword == "LASTBEAT") begin
        fields = $sscanf(text, "LASTBEAT %d %d %d", cell_id, subframe, beat) == 3;
        if (fields) scoreboard.add_last_beat(cell_id, subframe, beat);
      end else if (keyword == "RERR") begin
        fields = $sscanf(text, "RERR %h %h", address, resp) == 2;
        if (fields) u_mem.add_read_error(address, resp);
      end else if (keyword == "WERRN") begin
        int unsigned burst;
        fields = $sscanf(text, "WERRN %d %d %h", cell_id, burst, resp) == 3;
        if (fields) u_mem.add_write_error_burst(cell_id, burst, resp);
      end else if (keyword == "WRITES_OUTSTANDING") begin
        fields = $sscanf(text, "WRITES_OUTSTANDING %d", value) == 1;
        scoreboard.writes_allowed = value;
      end else if (keyword == "ERROR_BEHIND") begin
        fields = $sscanf(text, "ERROR_BEHIND %d", value) == 1;
        scoreboard.errors_behind = value;
      end else if (keyword == "WERR") begin
        fields = $sscanf(text, "WERR %h %h", address, resp) == 2;
        if (fields) u_mem.add_write_error(address, resp);
      end else begin
        fields = 0;
      end
      if (fields != 1) begin
        check_fail($sformatf("%s line %0d: cannot parse '%s'", path, line_number, text));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    if (!have_cycles) check_fail($sformatf("%s: no CYCLES line", path));
    return have_cycles;
  endfunction

  task automatic run_command(cmd_t command);
    logic [31:0] data;
    case (command.kind)
      CmdWrite: reg_write(command.address, command.data);
      CmdRead: begin
        reg_read(command.address, data);
        check_equal($sformatf("apb.txt line %0d: read of 0x%03h", command.line, command.address),
                    data & command.mask, command.data & command.mask);
      end
      CmdWait: wait_cycles(command.count);
      CmdAbort: abort_in_flight(command.address, command.count);
      CmdAbortQueued: abort_fft_job(command.address, command.count, 0);
      CmdAbortRunning: abort_fft_job(command.address, command.count, 1);
      CmdRing:
      new_ring(command.address, {command.data, 8'h00}, command.mask[15:0], command.mask[31:16],
               command.count);
      default: ;
    endcase
  endtask

  // abort in mid-traffic, then wait for its completion
  task automatic abort_in_flight(int cell_id, longint unsigned timeout);
    logic [31:0] data;
    longint unsigned start = cycle;
    while (!u_dut.u_perf_mon.abort_ready(
        cell_id
    ) && cycle - start < timeout && !stop_threads)
      @(posedge clk);
    if (stop_threads) return;
    check_true($sformatf(
               "cell %0d: a read, a write and an item in flight when the abort is written", cell_id
               ), u_dut.u_perf_mon.abort_ready(cell_id));
    $display("[%0d] cell %0d abort written with %0d reads and %0d writes outstanding", cycle,
             cell_id, u_dut.u_perf_mon.reads_out[cell_id], u_dut.u_perf_mon.writes_out[cell_id]);
    reg_write(CellBase[cell_id] + RegCtrl, 32'h2);
    start = cycle;
    do begin
      wait_cycles(16);
      reg_read(CellBase[cell_id] + RegCtrl, data);
    end while (data[1] && cycle - start < timeout && !stop_threads);
    $display("[%0d] cell %0d abort seen complete by polling", cycle, cell_id);
    check_equal($sformatf("cell %0d CTRL after the abort", cell_id), data, 0);
    reg_expect(CellBase[cell_id] + RegStatus, 0, 32'h0000_0003, "after the abort");
    reg_expect(CellBase[cell_id] + RegIrqStatus, 32'h40, 32'h0000_0040, "abort done");
  endtask

  function automatic bit fft_trigger(int cell_id, bit running);
    if (running) return u_dut.u_perf_mon.fft_started(cell_id);
    return u_dut.u_perf_mon.fft_queued_behind(cell_id);
  endfunction

  // abort with a transform job of the cell queued behind the other cell's, or as a job of the cell
  // starts, then wait for completion
  task automatic abort_fft_job(int cell_id, longint unsigned timeout, bit running);
    logic [31:0] data;
    longint unsigned start = cycle;
    while (!fft_trigger(cell_id, running) && cycle - start < timeout && !stop_threads) @(posedge clk);
    if (stop_threads) return;
    check_true($sformatf("cell %0d: a transform job %s when the abort is written", cell_id,
                         running ? "just started" : "queued behind the other cell's"),
               fft_trigger(cell_id, running));
    $display("[%0d] cell %0d abort written with a transform job %s, %0d writes outstanding", cycle,
             cell_id, running ? "just started" : "queued behind the other cell's",
             u_dut.u_perf_mon.writes_out[cell_id]);
    reg_write(CellBase[cell_id] + RegCtrl, 32'h2);
    start = cycle;
    do begin
      wait_cycles(16);
      reg_read(CellBase[cell_id] + RegCtrl, data);
    end while (data[1] && cycle - start < timeout && !stop_threads);
    $display("[%0d] cell %0d abort seen complete by polling", cycle, cell_id);
    check_equal($sformatf("cell %0d CTRL after the abort", cell_id), data, 0);
    reg_expect(CellBase[cell_id] + RegStatus, 0, 32'h0000_0073, "after the abort");
    reg_expect(CellBase[cell_id] + RegIrqStatus, 32'h40, 32'h0000_0040, "abort done");
  endtask

  // software fills a new descriptor ring from the generated one and enables the cell
  task automatic new_ring(int cell_id, logic [39:0] base, int unsigned log2, int unsigned first,
                          int unsigned count);
    logic [31:0] data;
    logic [39:0] old_base;
    int unsigned old_log2;
    logic [15:0] consumed;
    logic [39:0] from;
    logic [39:0] to;
    reg_read(CellBase[cell_id] + RegDringBaseLo, data);
    old_base[31:0] = data;
    reg_read(CellBase[cell_id] + RegDringBaseHi, data);
    old_base[39:32] = data[7:0];
    reg_read(CellBase[cell_id] + RegDringLog2, data);
    old_log2 = data[3:0] > 12 ? 12 : data[3:0];
    reg_read(CellBase[cell_id] + RegDringCons, data);
    consumed = data[15:0];
    for (int unsigned m = 0; m < count; m++) begin
      from = old_base + 40'(256 * ((first + m) % (1 << old_log2)));
      to   = base + 40'(256 * ((consumed + m) % (1 << log2)));
      for (int w = 0; w < 18; w++)
      u_mem.write_word(to + 40'(8 * w), u_mem.read_word(from + 40'(8 * w)));
    end
    $display("[%0d] cell %0d new descriptor ring at 0x%010h from index %0d, %0d descriptors",
             cycle, cell_id, base, consumed, count);
    reg_write(CellBase[cell_id] + RegDringBaseLo, base[31:0]);
    reg_write(CellBase[cell_id] + RegDringBaseHi, 32'(base[39:32]));
    reg_write(CellBase[cell_id] + RegDringLog2, log2);
    reg_write(CellBase[cell_id] + RegDringProd, 32'(consumed + 16'(count)));
    reg_write(CellBase[cell_id] + RegCtrl, 32'h1);
  endtask

  // software reads of the report rings
  task automatic drain_ring(int cell_id);
    logic [31:0] write_index;
    logic [15:0] ahead;
    logic [15:0] index;
    logic [39:0] address;
    rec_t rec;
    if (!ring_used[cell_id]) return;
    reg_read(CellBase[cell_id] + RegRringWr, write_index);
    if (!rst_n) return;
    ahead = 16'(scoreboard.written[cell_id]) - write_index[15:0];
    check_true($sformatf(
               "cell %0d RRING_WR %0d ahead of %0d write responses",
               cell_id,
               write_index[15:0],
               scoreboard.written[cell_id]
               ), ahead < 16'h8000);
    check_true($sformatf(
               "cell %0d RRING_WR %0d more than a ring past RRING_RD %0d",
               cell_id,
               write_index[15:0],
               ring_read[cell_id]
               ), 32'(write_index[15:0] - ring_read[cell_id]) <= ring_size(cell_id));
    index = ring_read[cell_id];
    while (index != write_index[15:0]) begin
      address = scoreboard.rring_base[cell_id] + 40'(32 * (index % ring_size(cell_id)));
      for (int w = 0; w < RecWords; w++) rec[w] = u_mem.read_word(address + 40'(8 * w));
      if (!scoreboard.ring_record[cell_id].exists(index)) begin
        check_fail($sformatf(
                   "cell %0d ring index %0d visible with no record written", cell_id, index));
      end else if (!scoreboard.ring_error[cell_id][index]) begin
        check_true($sformatf(
                   "cell %0d ring index %0d: software read %s, block wrote %s",
                   cell_id,
                   index,
                   rec_text(
                       rec
                   ),
                   rec_text(
                       scoreboard.ring_record[cell_id][index]
                   )
                   ), rec == scoreboard.ring_record[cell_id][index]);
      end
      index++;
    end
    if (index != ring_read[cell_id]) reg_write(CellBase[cell_id] + RegRringRd, 32'(index));
  endtask

  task automatic poll_thread();
    poll_running = 1;
    while (!stop_threads) begin
      wait_cycles(poll_interval);
      if (stop_threads) break;
      for (int c = 0; c < NumCells; c++) drain_ring(c);
    end
    poll_running = 0;
  endtask

  task automatic script_thread(int first);
    script_running = 1;
    for (int k = first; k < script.size() && !stop_threads; k++) begin
      if (script[k].kind == CmdStream) begin
        check_fail($sformatf("apb.txt line %0d: second STREAM", script[k].line));
      end else begin
        run_command(script[k]);
      end
    end
    script_running = 0;
  endtask

  task automatic stop_all_threads();
    stop_threads = 1;
    while (poll_running || script_running || u_host.busy) @(posedge clk);
    stop_threads = 0;
  endtask

  // one pass of the host script and the stream; returns when the run ends or a reset is due
  task automatic run_pass(output bit interrupted);
    int stream_at = -1;
    longint unsigned stream_cycle;
    interrupted = 0;
    for (int k = 0; k < script.size(); k++) begin
      if (script[k].kind == CmdStream) begin
        stream_at = k;
        break;
      end
      run_command(script[k]);
    end
    u_radio.start();
    stream_cycle = cycle;
    scoreboard.stream_start = u_radio.start_cycle;
    scoreboard.streaming = 1;
    u_watchdog.arm(cycles_limit, "expected records");
    if (stream_at >= 0) begin
      fork
        script_thread(stream_at + 1);
      join_none
    end
    fork
      poll_thread();
    join_none
    forever begin
      @(posedge clk);
      if (scoreboard.all_seen() && u_radio.done && !script_running) break;
      if (u_watchdog.fired) break;
      if (reset_after != 0 && cycle - stream_cycle >= reset_after) begin
        interrupted = 1;
        break;
      end
    end
    if (!interrupted) u_watchdog.disarm();
  endtask

  // register snapshot for the log
  task automatic dump_state();
    logic [31:0] data;
    string line;
    line = "lane errors";
    for (int lane = 0; lane < NumLanes; lane++) begin
      reg_read(RegLaneErrors + 12'(4 * lane), data);
      line = {line, $sformatf(" %0d", data)};
    end
    $display("[%0d] %s, beats taken %0d %0d %0d %0d, %0d AXI reads, %0d record writes", cycle,
             line, beats_taken[0], beats_taken[1], beats_taken[2], beats_taken[3],
             u_axi_chk.ar_total, u_mon.responses[0] + u_mon.responses[1]);
    for (int c = 0; c < NumCells; c++) begin
      line = $sformatf("cell %0d state:", c);
      foreach (DumpNames[k]) begin
        reg_read(CellBase[c] + DumpOffsets[k], data);
        line = {line, $sformatf(" %s=%0h", DumpNames[k], data)};
      end
      $display("%s", line);
    end
  endtask

  task automatic test_case();
    bit interrupted;
    logic [31:0] data;
    int unsigned reset_length;
    ykp_tb_rng rng = new(seed ^ 32'h5a5a);

    if (case_dir == "") begin
      check_fail("no +case_dir given");
      return;
    end
    if (!load_run({case_dir, "/run.txt"})) return;
    if (!scoreboard.load_expected({case_dir, "/expected.txt"})) return;
    if (!load_script({case_dir, "/apb.txt"})) return;
    if (!u_radio.load(case_dir)) return;
    if (!u_mem.load({case_dir, "/mem.hex"})) return;
    $display("case %s: %0d expected records, watchdog %0d cycles", case_dir,
             scoreboard.expected_total(), cycles_limit);

    reset_length = 2 + rng.below(8);
    apply_reset(reset_length);
    run_pass(interrupted);

    // reset in mid-traffic, then the whole case again from the first cycle after reset
    if (interrupted) begin
      $display("[%0d] reset in mid-traffic: %0d records written so far", cycle,
               scoreboard.consumed_total());
      stop_all_threads();
      u_watchdog.disarm();
      apply_reset(2 + rng.below(8));
      scoreboard.clear_run();
      for (int c = 0; c < NumCells; c++) begin
        ring_read[c] = 0;
        ring_used[c] = 0;
      end
      reset_after = 0;
      run_pass(interrupted);
    end

    // quiet period for extra records
    wait_cycles(4096);
    stop_all_threads();
    for (int c = 0; c < NumCells; c++) drain_ring(c);

    dump_state();

    // registers and figures of the throughput, isolation and scheduling checks
    foreach (u_dut.u_perf_mon.reg_checks[k]) begin
      reg_expect(
          CellBase[u_dut.u_perf_mon.reg_checks[k].cell_id] + u_dut.u_perf_mon.reg_checks[k].offset,
          u_dut.u_perf_mon.reg_checks[k].value, 32'hFFFF_FFFF, "at the end of the run");
    end
    if (u_dut.u_perf_mon.enabled) begin
      for (int c = 0; c < NumCells; c++) begin
        reg_expect(CellBase[c] + 12'h68, u_dut.u_perf_mon.expired_tokens[c], 32'hFFFF_FFFF,
                   "CNT_EXPIRED against the expired end tokens");
      end
    end
    u_dut.u_perf_mon.final_report();

    // dropped records against the counter
    for (int c = 0; c < NumCells; c++) begin
      if (!ring_used[c] || cnt_dropped_written[c]) continue;
      reg_read(CellBase[c] + RegCntDropped, data);
      check_equal($sformatf("cell %0d CNT_DROPPED against sequence gaps", c), data,
                  scoreboard.dropped[c]);
    end
    scoreboard.final_check();
  endtask

  // register map from the interface specification
  typedef enum {
    AccRo,
    AccRw,
    AccW1c,
    AccClear,
    AccCtrl
  } access_e;

  typedef struct {
    string name;
    logic [11:0] address;
    access_e access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs[$];

  function automatic void add_reg(string name, logic [11:0] address, access_e access,
                                  logic [31:0] reset, logic [31:0] mask);
    reg_t entry;
    entry.name = name;
    entry.address = address;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    regs.push_back(entry);
  endfunction

  function automatic void build_register_map();
    regs.delete();
    add_reg("ID", 12'h000, AccRo, IdValue, 32'h0);
    for (int lane = 0; lane < NumLanes; lane++)
    add_reg($sformatf("LANE_ERRORS%0d", lane), 12'h010 + 12'(4 * lane), AccClear, 0, 32'h0);
    for (int c = 0; c < NumCells; c++) begin
      logic [11:0] b = CellBase[c];
      string p = $sformatf("cell %0d ", c);
      add_reg({p, "CTRL"}, b + 12'h00, AccCtrl, 0, 32'h1);
      add_reg({p, "STATUS"}, b + 12'h04, AccRo, 0, 32'h0);
      add_reg({p, "IRQ_STATUS"}, b + 12'h08, AccW1c, 0, 32'h0);
      add_reg({p, "IRQ_ENABLE"}, b + 12'h0C, AccRw, 0, 32'h0000_00FF);
      add_reg({p, "DRING_BASE_LO"}, b + 12'h10, AccRw, 0, 32'hFFFF_FF00);
      add_reg({p, "DRING_BASE_HI"}, b + 12'h14, AccRw, 0, 32'h0000_00FF);
      add_reg({p, "DRING_LOG2"}, b + 12'h18, AccRw, 0, 32'h0000_000F);
      add_reg({p, "DRING_PROD"}, b + 12'h1C, AccRw, 0, 32'h0000_FFFF);
      add_reg({p, "DRING_CONS"}, b + 12'h20, AccRo, 0, 32'h0);
      add_reg({p, "RRING_BASE_LO"}, b + 12'h24, AccRw, 0, 32'hFFFF_FFE0);
      add_reg({p, "RRING_BASE_HI"}, b + 12'h28, AccRw, 0, 32'h0000_00FF);
      add_reg({p, "RRING_LOG2"}, b + 12'h2C, AccRw, 0, 32'h0000_000F);
      add_reg({p, "RRING_WR"}, b + 12'h30, AccRo, 0, 32'h0);
      add_reg({p, "RRING_RD"}, b + 12'h34, AccRw, 0, 32'h0000_FFFF);
      add_reg({p, "THRESH_A"}, b + 12'h38, AccRw, 32'h0A00, 32'h0000_FFFF);
      add_reg({p, "THRESH_B"}, b + 12'h3C, AccRw, 0, 32'hFFFF_FFFF);
      add_reg({p, "SIDELOBE"}, b + 12'h40, AccRw, 32'h0A00, 32'h0000_FFFF);
      add_reg({p, "PRE_THRESH"}, b + 12'h44, AccRw, 32'h0200, 32'h0000_FFFF);
      add_reg({p, "BUDGET"}, b + 12'h48, AccRw, 32'd80000, 32'h000F_FFFF);
      add_reg({p, "WEIGHT"}, b + 12'h4C, AccRw, 1, 32'h0000_000F);
      add_reg({p, "SUBFRAME"}, b + 12'h50, AccRo, 32'hFFFF, 32'h0);
      add_reg({p, "CNT_DROPPED"}, b + 12'h54, AccClear, 0, 32'h0);
      add_reg({p, "CNT_OVERRUN"}, b + 12'h58, AccClear, 0, 32'h0);
      add_reg({p, "CNT_DESC_ERROR"}, b + 12'h5C, AccClear, 0, 32'h0);
      add_reg({p, "CNT_RPT_ERROR"}, b + 12'h60, AccClear, 0, 32'h0);
      add_reg({p, "CNT_STREAM_ERROR"}, b + 12'h64, AccClear, 0, 32'h0);
      add_reg({p, "CNT_EXPIRED"}, b + 12'h68, AccClear, 0, 32'h0);
      add_reg({p, "GUARD"}, b + 12'h6C, AccRw, 2, 32'h0000_0003);
      add_reg({p, "CNT_FFT_SAT"}, b + 12'h70, AccClear, 0, 32'h0);
    end
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strobes);
    logic [31:0] merged = old_value;
    for (int b = 0; b < 4; b++) if (strobes[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  task automatic expect_all(string when, logic [31:0] values[$]);
    foreach (regs[i]) reg_expect(regs[i].address, values[i], 32'hFFFF_FFFF, {regs[i].name, when});
  endtask

  task automatic expect_reset_values(string when);
    logic [31:0] values[$];
    foreach (regs[i]) values.push_back(regs[i].reset);
    expect_all(when, values);
  endtask

  task automatic send_lane_beats(int lane, logic [3:0] user, int count);
    for (int k = 0; k < count; k++) u_radio.push_beat(lane, user, 32'(k * 32'h0001_0003));
  endtask

  task automatic wait_radio_idle();
    while (!u_radio.manual_idle()) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_abort(int cell_id);
    logic [31:0] data;
    longint unsigned started = cycle;
    do begin
      reg_read(CellBase[cell_id] + RegCtrl, data);
    end while (data[1] && cycle - started < 4096 + 16);
    check_true($sformatf("cell %0d abort done within 4,096 cycles", cell_id), !data[1]);
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] values[$];
    logic [31:0] pattern;
    logic [3:0] strobes;
    ykp_tb_rng rng = new(seed ^ 32'h0f0f);

    build_register_map();

    // an access in the first cycle after reset
    apply_reset(3 + rng.below(6));
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "first cycle after reset");
    expect_reset_values("reset value");
    check_equal("irq after reset", irq, 0);

    // read-write fields, reserved bits read as zero
    $display("[%0d] regs: read-write fields, %0d checks so far", cycle,
             passed_count + failed_count);
    foreach (regs[i]) begin
      if (regs[i].access != AccRw) continue;
      for (int k = 0; k < 5; k++) begin
        case (k)
          0: pattern = 32'hFFFF_FFFF;
          1: pattern = 32'h0000_0000;
          2: pattern = 32'hA5A5_A5A5;
          3: pattern = 32'h5A5A_5A5A;
          default: pattern = rng.next();
        endcase
        reg_write(regs[i].address, pattern);
        reg_expect(regs[i].address, pattern & regs[i].mask, 32'hFFFF_FFFF, $sformatf(
                   "%s after writing 0x%08h", regs[i].name, pattern));
      end

      // byte strobes
      for (int k = 0; k < 6; k++) begin
        logic [31:0] previous = rng.next() & regs[i].mask;
        reg_write(regs[i].address, previous);
        pattern = rng.next();
        strobes = k < 4 ? 4'(1 << k) : (k == 4 ? 4'h0 : 4'(rng.below(16)));
        reg_write(regs[i].address, pattern, strobes);
        reg_expect(regs[i].address, merge_bytes(previous, pattern, strobes) & regs[i].mask,
                   32'hFFFF_FFFF, $sformatf(
                   "%s after 0x%08h with pstrb %04b", regs[i].name, pattern, strobes));
      end
    end

    // read-only, write-one-to-clear and counters ignore or clear on writes
    $display("[%0d] regs: read-only fields, %0d checks so far", cycle, passed_count + failed_count);
    foreach (regs[i]) begin
      if (regs[i].access == AccRw || regs[i].access == AccCtrl) continue;
      reg_write(regs[i].address, 32'hFFFF_FFFF);
      reg_expect(regs[i].address, regs[i].access == AccRo ? regs[i].reset : 32'h0, 32'hFFFF_FFFF, {
                 regs[i].name, " after writing ones"});
    end

    // unmapped addresses: error, read zero, change nothing
    $display("[%0d] regs: unmapped addresses, %0d checks so far", cycle,
             passed_count + failed_count);
    values.delete();
    foreach (regs[i]) begin
      if (regs[i].access == AccRw) begin
        pattern = rng.next() & regs[i].mask;
        if (regs[i].name.substr(regs[i].name.len() - 4, regs[i].name.len() - 1) == "PROD")
          pattern = 0;
        reg_write(regs[i].address, pattern);
        values.push_back(pattern);
      end else begin
        values.push_back(regs[i].access == AccRo ? regs[i].reset : 32'h0);
      end
    end
    for (int word = 0; word < 1024; word++) begin
      logic [11:0] address = 12'(4 * word);
      if (register_mapped(address)) continue;
      reg_read(address, data);
      check_equal($sformatf("read of unmapped 0x%03h", address), data, 0);
      reg_write(address, 32'hFFFF_FFFF);
    end
    foreach (MisalignedAddresses[k]) begin
      reg_read(MisalignedAddresses[k], data);
      check_equal($sformatf("read of misaligned 0x%03h", MisalignedAddresses[k]), data, 0);
      reg_write(MisalignedAddresses[k], 32'hFFFF_FFFF);
    end
    expect_all(" after unmapped writes", values);

    // enable with nothing pending fetches nothing
    $display("[%0d] regs: enable, %0d checks so far", cycle, passed_count + failed_count);
    for (int c = 0; c < NumCells; c++) begin
      reg_write(CellBase[c] + RegDringProd, 0);
      reg_write(CellBase[c] + RegCtrl, 32'h1);
      reg_expect(CellBase[c] + RegCtrl, 32'h1, 32'hFFFF_FFFF, "ENABLE set");
      reg_expect(CellBase[c] + RegStatus, 32'h1, 32'h0000_0001, "STATUS enabled");
      reg_write(CellBase[c] + RegCtrl, 32'h0);
      reg_expect(CellBase[c] + RegCtrl, 32'h0, 32'hFFFF_FFFF, "ENABLE cleared");
      reg_expect(CellBase[c] + RegStatus, 32'h0, 32'hFFFF_FFFF, "STATUS disabled");
    end

    // abort of an idle cell sets abort done, which clears only with its own byte strobe
    $display("[%0d] regs: abort, %0d checks so far", cycle, passed_count + failed_count);
    for (int c = 0; c < NumCells; c++) begin
      int other = 1 - c;
      reg_write(CellBase[c] + RegIrqEnable, 32'h0);
      reg_write(CellBase[other] + RegIrqEnable, 32'hFF);
      reg_write(CellBase[c] + RegCtrl, 32'h3);
      wait_abort(c);
      reg_expect(CellBase[c] + RegCtrl, 32'h0, 32'hFFFF_FFFF, "after abort with ENABLE");
      reg_expect(CellBase[c] + RegStatus, 32'h0, 32'h0000_0003, "after abort");
      reg_expect(CellBase[c] + RegIrqStatus, 32'h40, 32'hFFFF_FFFF, "abort done");
      reg_expect(CellBase[other] + RegIrqStatus, 32'h0, 32'hFFFF_FFFF, "other cell");
      check_equal($sformatf("irq with cell %0d abort done masked", c), irq, 0);
      reg_write(CellBase[c] + RegIrqEnable, 32'h40);
      @(posedge clk);
      check_equal($sformatf("irq with cell %0d abort done enabled", c), irq,
                  c == 0 ? 2'b01 : 2'b10);
      reg_write(CellBase[c] + RegIrqStatus, 32'h0000_4040, 4'b0010);
      reg_expect(CellBase[c] + RegIrqStatus, 32'h40, 32'hFFFF_FFFF, "W1C with the wrong strobe");
      reg_write(CellBase[c] + RegIrqStatus, 32'h0000_00BF);
      reg_expect(CellBase[c] + RegIrqStatus, 32'h40, 32'hFFFF_FFFF, "W1C of other bits");
      reg_write(CellBase[c] + RegIrqStatus, 32'h0000_0040, 4'b0001);
      reg_expect(CellBase[c] + RegIrqStatus, 32'h0, 32'hFFFF_FFFF, "W1C");
      @(posedge clk);
      check_equal($sformatf("irq after cell %0d W1C", c), irq, 0);
      reg_write(CellBase[c] + RegIrqEnable, 32'h0);
      reg_write(CellBase[other] + RegIrqEnable, 32'h0);
    end

    // lane errors count beats on the wrong lane; any write clears
    $display("[%0d] regs: lane errors, %0d checks so far", cycle, passed_count + failed_count);
    send_lane_beats(0, 4'b0100, 3);  // cell 1 on lane 0
    send_lane_beats(1, 4'b0001, 2);  // antenna 1 on lane 1
    send_lane_beats(2, 4'b0010, 1);  // cell 0 on lane 2
    send_lane_beats(3, 4'b0000, 4);  // cell 0, antenna 0 on lane 3
    send_lane_beats(0, 4'b0001, 5);  // right lane
    send_lane_beats(3, 4'b0111, 5);  // right lane
    wait_radio_idle();
    reg_expect(RegLaneErrors + 12'h0, 3, 32'hFFFF_FFFF, "LANE_ERRORS0");
    reg_expect(RegLaneErrors + 12'h4, 2, 32'hFFFF_FFFF, "LANE_ERRORS1");
    reg_expect(RegLaneErrors + 12'h8, 1, 32'hFFFF_FFFF, "LANE_ERRORS2");
    reg_expect(RegLaneErrors + 12'hC, 4, 32'hFFFF_FFFF, "LANE_ERRORS3");
    reg_write(RegLaneErrors + 12'h4, 32'h0000_0055, 4'b0010);
    reg_expect(RegLaneErrors + 12'h4, 0, 32'hFFFF_FFFF, "LANE_ERRORS1 after a write");
    reg_expect(RegLaneErrors + 12'h0, 3, 32'hFFFF_FFFF, "LANE_ERRORS0 after clearing lane 1");

    // a beat taken in the cycle of the clearing write is counted after the clear
    fork
      reg_write(RegLaneErrors + 12'h8, 32'h0, 4'h0);
    join_none
    do @(posedge clk); while (!(apb_psel && !apb_penable));
    u_radio.push_beat(2, 4'b0000, 32'h0);
    do @(posedge clk); while (u_host.busy);
    wait_radio_idle();
    reg_expect(RegLaneErrors + 12'h8, 1, 32'hFFFF_FFFF, "LANE_ERRORS2 cleared with an event");

    // subframe markers of antenna 0; a marker on the wrong lane is dropped
    $display("[%0d] regs: markers, %0d checks so far", cycle, passed_count + failed_count);
    u_radio.push_beat(0, 4'b1000, 32'h0);
    send_lane_beats(0, 4'b0001, 4);
    u_radio.push_beat(0, 4'b1100, 32'h0);
    send_lane_beats(0, 4'b0000, 4);
    u_radio.push_beat(0, 4'b1000, 32'h0);
    u_radio.push_beat(2, 4'b1100, 32'h0);
    wait_radio_idle();
    reg_expect(CellBase[0] + RegSubframe, 1, 32'hFFFF_FFFF, "cell 0 after two markers");
    reg_expect(CellBase[1] + RegSubframe, 0, 32'hFFFF_FFFF, "cell 1 after one marker");
    reg_expect(RegLaneErrors + 12'h0, 4, 32'hFFFF_FFFF, "LANE_ERRORS0 with a wrong-lane marker");
    reg_expect(CellBase[0] + RegCntStreamError, 0, 32'hFFFF_FFFF, "no stream error");

    // saturation at 65,535
    $display("[%0d] regs: saturation, %0d checks so far", cycle, passed_count + failed_count);
    send_lane_beats(3, 4'b0000, 65535 - 4 + 7);
    wait_radio_idle();
    reg_expect(RegLaneErrors + 12'hC, 65535, 32'hFFFF_FFFF, "LANE_ERRORS3 saturated");
    reg_write(RegLaneErrors + 12'hC, 0);
    reg_expect(RegLaneErrors + 12'hC, 0, 32'hFFFF_FFFF, "LANE_ERRORS3 cleared");

    // reset with registers changed, then an apb access and a lane beat in the first cycle
    $display("[%0d] regs: second reset, %0d checks so far", cycle, passed_count + failed_count);
    for (int c = 0; c < NumCells; c++) reg_write(CellBase[c] + 12'h38, 32'h1234);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2 + rng.below(6)) @(posedge clk);
    rst_n <= 1'b1;
    u_radio.push_beat(1, 4'b0000, 32'h0);
    reg_write(CellBase[1] + 12'h38, 32'h0000_5678);
    reg_expect(CellBase[1] + 12'h38, 32'h5678, 32'hFFFF_FFFF, "written in the first cycle");
    reg_expect(RegLaneErrors + 12'h4, 1, 32'hFFFF_FFFF, "beat in the first cycle after reset");
    regs[0].reset = IdValue;
    values.delete();
    foreach (regs[i]) begin
      values.push_back(regs[i].reset);
      if (regs[i].address == RegLaneErrors + 12'h4) values[i] = 1;
      if (regs[i].address == CellBase[1] + 12'h38) values[i] = 32'h5678;
    end
    expect_all(" after a second reset", values);
  endtask

  // error records of invalid and late descriptors, with fields from the specification
  function automatic logic [63:0] desc_word0(logic [15:0] start, logic [19:0] offset,
                                             logic [15:0] cp, logic [9:0] ncs);
    return {2'b00, ncs, cp, offset, start};
  endfunction

  function automatic logic [63:0] desc_word1(logic [7:0] tag, logic [6:0] roots, logic [3:0] reps,
                                             logic [3:0] fft, logic [7:0] ratio, logic [31:0] freq);
    return {tag, 1'b0, roots, reps, fft, ratio, freq};
  endfunction

  typedef struct {
    logic [63:0] word0;
    logic [63:0] word1;
    logic [63:0] root_word;
    logic [7:0]  code;
  } desc_t;

  task automatic test_desc_err(bit axi_errors);
    desc_t descs[NumCells][$];
    desc_t entry;
    logic [39:0] dring_base[NumCells];
    logic [39:0] rring_base[NumCells];
    logic [31:0] data;
    rec_t rec;
    ykp_tb_rng rng = new(seed ^ 32'h3c3c);

    dring_base[0] = 40'h01_2000_0000;
    dring_base[1] = 40'h00_0040_0F00;
    rring_base[0] = 40'h02_0000_1FE0;
    rring_base[1] = 40'h00_0080_0000;

    // cell 0
    entry.root_word = 64'h0000_0000_0000_0081;
    entry.word0 = desc_word0(16'd5, 20'd0, 16'd3168, 10'd13);
    entry.word1 = desc_word1(8'h11, 7'd1, 4'd1, 4'd10, 8'd20, 32'h0);
    entry.code = 1;
    descs[0].push_back(entry);  // ratio
    entry.word1 = desc_word1(8'h12, 7'd1, 4'd1, 4'd8, 8'd24, 32'h0);
    descs[0].push_back(entry);  // fft size with ratio 24
    entry.word1 = desc_word1(8'h13, 7'd1, 4'd3, 4'd10, 8'd24, 32'h0);
    descs[0].push_back(entry);  // repetitions
    entry.word1 = desc_word1(8'h14, 7'd1, 4'd2, 4'd8, 8'd16, 32'h0);
    descs[0].push_back(entry);  // two repetitions of the short sequence
    entry.word0 = desc_word0(16'd6, 20'd0, 16'd3168, 10'd839);
    entry.word1 = desc_word1(8'h15, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0);
    descs[0].push_back(entry);  // ncs of NZC
    entry.word0 = desc_word0(16'd7, 20'd0, 16'd3168, 10'd13);
    entry.word1 = desc_word1(8'h16, 7'd0, 4'd1, 4'd10, 8'd24, 32'h0);
    descs[0].push_back(entry);  // no roots
    entry.word1 = desc_word1(8'h17, 7'd65, 4'd1, 4'd10, 8'd24, 32'h0);
    descs[0].push_back(entry);  // 65 roots
    entry.word1 = desc_word1(8'h18, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0);
    entry.root_word = 64'h0000_0000_0000_0347;
    descs[0].push_back(entry);  // root 839
    entry.root_word = 64'hFFFF_FFFF_FFFF_FC00;
    descs[0].push_back(entry);  // root 0, upper bits ignored
    entry.root_word = 64'h0000_0000_0000_0081;
    entry.word0 = desc_word0(16'hFFFF, 20'd0, 16'd3168, 10'd13) | 64'hC000_0000_0000_0000;
    entry.word1 = desc_word1(8'h19, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0) | 64'h0080_0000_0000_0000;
    entry.code = 2;
    descs[0].push_back(entry);  // late, reserved bits set
    entry.word0 = desc_word0(16'h7FFF, 20'd0, 16'd3168, 10'd13);
    entry.word1 = desc_word1(8'h1A, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0);
    descs[0].push_back(entry);  // half a count behind

    // cell 1, short sequences
    entry.root_word = 64'h0000_0000_0000_008B;
    entry.word0 = desc_word0(16'd9, 20'd100, 16'd448, 10'd13);
    entry.word1 = desc_word1(8'h21, 7'd1, 4'd1, 4'd8, 8'd16, 32'h1234_5678);
    entry.code = 1;
    descs[1].push_back(entry);  // root 139
    entry.root_word = 64'h0000_0000_0000_001D;
    entry.word0 = desc_word0(16'd9, 20'd100, 16'd448, 10'd139);
    descs[1].push_back(entry);  // ncs of NZC
    entry.word0 = desc_word0(16'd9, 20'd100, 16'd448, 10'd13);
    entry.word1 = desc_word1(8'h23, 7'd1, 4'd1, 4'd10, 8'd16, 32'h0);
    descs[1].push_back(entry);  // fft size with ratio 16
    entry.word0 = desc_word0(16'hFFFF, 20'd100, 16'd448, 10'd0);
    entry.word1 = desc_word1(8'h24, 7'd1, 4'd1, 4'd8, 8'd16, 32'h0);
    entry.code  = 2;
    descs[1].push_back(entry);  // late

    build_register_map();
    apply_reset(2 + rng.below(6));
    for (int c = 0; c < NumCells; c++) begin
      int unsigned log2 = 4;
      for (int i = 0; i < descs[c].size(); i++) begin
        logic [39:0] address = dring_base[c] + 40'(256 * i);
        u_mem.write_word(address, descs[c][i].word0);
        u_mem.write_word(address + 8, descs[c][i].word1);
        u_mem.write_word(address + 16, descs[c][i].root_word);
        for (int w = 3; w < 18; w++) u_mem.write_word(address + 40'(8 * w), 64'h0);
        rec[0] = {
          8'h00, descs[c][i].word1[63:56], descs[c][i].word0[15:0], 16'(i), 6'b0, 1'(c), 1'b0, 8'd3
        };
        rec[1] = {40'h0, 16'(i), descs[c][i].code};
        rec[2] = descs[c][i].word0;
        rec[3] = descs[c][i].word1;
        scoreboard.expect_list[c].record.push_back(rec);
        scoreboard.expect_list[c].mask.push_back({
                                                 64'hFFFF_FFFF_FFFF_FFFF,
                                                 64'hFFFF_FFFF_FFFF_FFFF,
                                                 64'h0000_0000_00FF_FFFF,
                                                 64'h00FF_FFFF_FFFF_03FF
                                                 });
        scoreboard.expect_list[c].line.push_back(i);
      end
      reg_write(CellBase[c] + RegDringBaseLo, dring_base[c][31:0]);
      reg_write(CellBase[c] + RegDringBaseHi, 32'(dring_base[c][39:32]));
      reg_write(CellBase[c] + RegDringLog2, log2);
      reg_write(CellBase[c] + RegRringBaseLo, rring_base[c][31:0]);
      reg_write(CellBase[c] + RegRringBaseHi, 32'(rring_base[c][39:32]));
      reg_write(CellBase[c] + RegRringLog2, 4);
      reg_write(CellBase[c] + RegIrqEnable, 32'h02);
      reg_write(CellBase[c] + RegDringProd, descs[c].size());
    end
    // an error response on the fifth descriptor of cell 0 and on the third record of cell 1
    if (axi_errors) begin
      u_mem.add_read_error(dring_base[0] + 40'(256 * 4), 2'b10);
      u_mem.add_write_error(rring_base[1] + 40'(32 * 2), 2'b11);
    end
    for (int c = 0; c < NumCells; c++) reg_write(CellBase[c] + RegCtrl, 1);

    // records drained by the poller
    u_watchdog.arm(20000, "descriptor error records");
    fork
      poll_thread();
    join_none

    // the read error disables cell 0 and leaves the descriptor pending; enabling clears it
    if (axi_errors) begin
      do begin
        wait_cycles(50);
        reg_read(CellBase[0] + RegStatus, data);
      end while (!data[2] && !u_watchdog.fired);
      check_equal("cell 0 STATUS after the read error", data, 32'h4);
      reg_expect(CellBase[0] + RegDringCons, 4, 32'hFFFF_FFFF, "descriptor with a read error");
      reg_expect(CellBase[0] + RegIrqStatus, 32'h04, 32'h0000_0004, "descriptor read error");
      reg_expect(CellBase[1] + RegStatus, 32'h1, 32'h0000_0005, "other cell after the read error");
      u_mem.clear_errors();
      reg_write(CellBase[0] + RegCtrl, 1);
      reg_expect(CellBase[0] + RegStatus, 32'h1, 32'h0000_0005, "enabled again");
    end
    while (!scoreboard.all_seen() && !u_watchdog.fired) @(posedge clk);
    u_watchdog.disarm();
    wait_cycles(2000);
    stop_all_threads();
    for (int c = 0; c < NumCells; c++) drain_ring(c);

    for (int c = 0; c < NumCells; c++) begin
      reg_expect(CellBase[c] + RegDringCons, descs[c].size(), 32'hFFFF_FFFF, "all consumed");
      reg_expect(CellBase[c] + RegRringWr, descs[c].size() - (axi_errors && c == 1 ? 1 : 0),
                 32'hFFFF_FFFF, "all written but the lost one");
      reg_expect(CellBase[c] + RegCntDescError, descs[c].size(), 32'hFFFF_FFFF, "CNT_DESC_ERROR");
      reg_expect(CellBase[c] + RegIrqStatus, axi_errors ? (c == 0 ? 32'h07 : 32'h0B) : 32'h03,
                 32'hFFFF_FFFF, "record and descriptor error");
      reg_expect(CellBase[c] + RegStatus, axi_errors && c == 1 ? 32'h9 : 32'h1, 32'hFFFF_FFFF,
                 "enabled, no slot in use");
      reg_expect(CellBase[c] + 12'h60, axi_errors && c == 1 ? 1 : 0, 32'hFFFF_FFFF,
                 "CNT_RPT_ERROR");
    end
    check_equal("irq with descriptor errors", irq, 2'b11);
    reg_write(CellBase[0] + RegIrqStatus, 32'h02);
    reg_expect(CellBase[0] + RegIrqStatus, axi_errors ? 32'h05 : 32'h01, 32'hFFFF_FFFF,
               "after W1C");
    @(posedge clk);
    check_equal("irq after W1C of cell 0", irq, 2'b10);
    reg_write(CellBase[1] + RegCntDescError, 32'h0);
    reg_expect(CellBase[1] + RegCntDescError, 0, 32'hFFFF_FFFF, "cleared by a write");
    scoreboard.final_check();
  endtask

  // abort of a cell with one occasion waiting for its subframe and one descriptor in the shadow
  task automatic test_abort();
    logic [39:0] dring_base[NumCells];
    logic [39:0] rring_base[NumCells];
    logic [63:0] word0[3];
    logic [63:0] word1[3];
    logic [31:0] data;
    rec_t rec;
    rec_t mask;
    ykp_tb_rng rng = new(seed ^ 32'h7e7e);

    dring_base[0] = 40'h00_0100_0000;
    dring_base[1] = 40'h00_0200_0000;
    rring_base[0] = 40'h00_0300_0000;
    rring_base[1] = 40'h00_0400_0000;

    build_register_map();
    apply_reset(2 + rng.below(6));

    // cell 0: two valid descriptors far ahead of the subframe count, then an invalid one
    word0[0] = desc_word0(16'd5, 20'd0, 16'd3168, 10'd13);
    word1[0] = desc_word1(8'h31, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0);
    word0[1] = desc_word0(16'd6, 20'd0, 16'd3168, 10'd13);
    word1[1] = desc_word1(8'h32, 7'd1, 4'd1, 4'd10, 8'd24, 32'h0);
    word0[2] = desc_word0(16'd7, 20'd0, 16'd3168, 10'd13);
    word1[2] = desc_word1(8'h33, 7'd1, 4'd1, 4'd10, 8'd0, 32'h0);
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < NumCells; c++) begin
        logic [39:0] address = dring_base[c] + 40'(256 * i);
        u_mem.write_word(address, word0[i]);
        u_mem.write_word(address + 8, c == 0 ? word1[i] : word1[2]);
        u_mem.write_word(address + 16, 64'h0000_0000_0000_0081);
        for (int w = 3; w < 18; w++) u_mem.write_word(address + 40'(8 * w), 64'h0);
      end
    end

    // expected: the aborted summary of descriptor 0, then the error record of descriptor 2
    rec = '0;
    rec[0] = {8'h00, 8'h31, 16'd5, 16'd0, 6'b0, 1'b0, 1'b0, 8'd2};
    rec[1] = {41'h0, 7'd0, 1'b0, 7'd0, 5'd0, 3'd2};
    mask = '0;
    mask[0] = 64'h00FF_FFFF_FFFF_03FF;
    mask[1] = 64'h0000_0000_007F_7F07;
    scoreboard.expect_list[0].record.push_back(rec);
    scoreboard.expect_list[0].mask.push_back(mask);
    scoreboard.expect_list[0].line.push_back(0);
    rec[0] = {8'h00, 8'h33, 16'd7, 16'd1, 6'b0, 1'b0, 1'b0, 8'd3};
    rec[1] = {40'h0, 16'd2, 8'd1};
    rec[2] = word0[2];
    rec[3] = word1[2];
    mask = {
      64'hFFFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_00FF_FFFF,
      64'h00FF_FFFF_FFFF_03FF
    };
    scoreboard.expect_list[0].record.push_back(rec);
    scoreboard.expect_list[0].mask.push_back(mask);
    scoreboard.expect_list[0].line.push_back(1);

    // cell 1: three invalid descriptors, running while cell 0 aborts
    for (int i = 0; i < 3; i++) begin
      rec[0] = {8'h00, 8'h33, word0[i][15:0], 16'(i), 6'b0, 1'b1, 1'b0, 8'd3};
      rec[1] = {40'h0, 16'(i), 8'd1};
      rec[2] = word0[i];
      rec[3] = word1[2];
      scoreboard.expect_list[1].record.push_back(rec);
      scoreboard.expect_list[1].mask.push_back(mask);
      scoreboard.expect_list[1].line.push_back(i);
    end

    for (int c = 0; c < NumCells; c++) begin
      reg_write(CellBase[c] + RegDringBaseLo, dring_base[c][31:0]);
      reg_write(CellBase[c] + RegDringBaseHi, 32'(dring_base[c][39:32]));
      reg_write(CellBase[c] + RegDringLog2, 2);
      reg_write(CellBase[c] + RegRringBaseLo, rring_base[c][31:0]);
      reg_write(CellBase[c] + RegRringBaseHi, 32'(rring_base[c][39:32]));
      reg_write(CellBase[c] + RegRringLog2, 4);
    end
    fork
      poll_thread();
    join_none

    reg_write(CellBase[0] + RegDringProd, 2);
    reg_write(CellBase[0] + RegCtrl, 1);
    u_watchdog.arm(20000, "abort test");
    do begin
      wait_cycles(20);
      reg_read(CellBase[0] + RegDringCons, data);
    end while (data != 2 && !u_watchdog.fired);
    wait_cycles(200);
    reg_expect(CellBase[0] + RegStatus, 32'h21, 32'h0000_0073, "two slots in use before the abort");

    reg_write(CellBase[1] + RegDringProd, 3);
    reg_write(CellBase[1] + RegCtrl, 1);
    reg_write(CellBase[0] + RegCtrl, 2);
    wait_abort(0);
    reg_expect(CellBase[0] + RegCtrl, 0, 32'hFFFF_FFFF, "after the abort");
    reg_expect(CellBase[0] + RegStatus, 0, 32'h0000_0073, "after the abort");
    reg_expect(CellBase[0] + RegIrqStatus, 32'h40, 32'h0000_0040, "abort done");
    reg_expect(CellBase[0] + RegDringCons, 2, 32'hFFFF_FFFF, "shadow descriptor counted");

    // the sequence goes on after the abort
    reg_write(CellBase[0] + RegDringProd, 3);
    reg_write(CellBase[0] + RegCtrl, 1);
    while (!scoreboard.all_seen() && !u_watchdog.fired) @(posedge clk);
    u_watchdog.disarm();
    wait_cycles(2000);
    stop_all_threads();
    for (int c = 0; c < NumCells; c++) drain_ring(c);
    reg_expect(CellBase[0] + RegDringCons, 3, 32'hFFFF_FFFF, "after re-enable");
    reg_expect(CellBase[1] + RegDringCons, 3, 32'hFFFF_FFFF, "other cell");
    reg_expect(CellBase[1] + RegCntDescError, 3, 32'hFFFF_FFFF, "other cell");
    reg_expect(CellBase[1] + RegIrqStatus, 32'h03, 32'hFFFF_FFFF, "other cell");
    scoreboard.final_check();
  endtask

  // main
  initial begin
    int unsigned ready_percent;
    int unsigned valid_percent;
    int unsigned latency;
    int unsigned latency_min;

    // the models set themselves up at time 0 first
    #1;
    scoreboard = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("poll=%d", poll_interval)) poll_interval = 500;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    if (!$value$plusargs("axi_ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("axi_valid=%d", valid_percent)) valid_percent = 80;
    if (!$value$plusargs("axi_latency=%d", latency)) latency = 40;
    if (!$value$plusargs("axi_latency_min=%d", latency_min)) latency_min = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    scoreboard.verbose = verbose;
    cycles_limit = 0;
    stop_threads = 0;
    poll_running = 0;
    script_running = 0;
    for (int c = 0; c < NumCells; c++) begin
      ring_used[c] = 0;
      ring_read[c] = 0;
      rring_lo[c] = 0;
      rring_hi[c] = 0;
      cnt_dropped_written[c] = 0;
    end
    u_mem.configure(seed, ready_percent, valid_percent, latency, latency_min);
    $display("test %s, seed %0d, AXI ready %0d%%, valid %0d%%, latency %0d to %0d", test_name, seed,
             ready_percent, valid_percent, latency_min > latency ? latency : latency_min, latency);

    case (test_name)
      "case": test_case();
      "regs": test_regs();
      "desc_err": test_desc_err(0);
      "axi_err": test_desc_err(1);
      "abort": test_abort();
      "irq": u_errors.test_irq();
      "ring_full": u_errors.test_ring(0);
      "queue_full": u_errors.test_ring(1);
      "err_reset": u_errors.test_reset();
      "abort_queued": u_errors.test_abort_queued();
      "abort_late": u_errors.test_abort_late();
      "abort_sweep": u_errors.test_abort_sweep();
      "rpt_overflow_error": u_errors.test_overflow_lost(0);
      "rpt_overflow_rewrite": u_errors.test_overflow_lost(1);
      "rpt_overflow_inflight": u_errors.test_overflow_inflight();
      "err_desc", "err_axi", "err_lanes", "err_stall", "err_sparse", "err_overlap":
      u_errors.test_case_checked(test_name);
      "overrun": u_overrun.test_overrun();
      default: check_fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    $display("%0d passed, %0d failed", passed_count, failed_count);
    $finish;
  end

endmodule
