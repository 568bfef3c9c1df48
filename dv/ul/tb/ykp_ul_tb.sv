// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_ul_tb;

  import ykp_tb_pkg::*;

  localparam int unsigned DataW = 128;
  localparam int unsigned BeatBytes = DataW / 8;
  localparam int unsigned RecBytes = 64;
  localparam int unsigned MaxGridBeats = 48;
  localparam int unsigned MaxHostBeats = 64;
  localparam int unsigned MaxWriteBeats = 12;
  localparam logic [11:0] CellBase[NumCells] = '{12'h100, 12'h200};

  // register offsets within a cell block
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h00;
  localparam logic [11:0] RegStatus = 12'h04;
  localparam logic [11:0] RegIrqStatus = 12'h08;
  localparam logic [11:0] RegIrqEnable = 12'h0C;
  localparam logic [11:0] RegDringBaseLo = 12'h10;
  localparam logic [11:0] RegDringLog2 = 12'h18;
  localparam logic [11:0] RegDringProd = 12'h1C;
  localparam logic [11:0] RegDringCons = 12'h20;
  localparam logic [11:0] RegRringBaseLo = 12'h24;
  localparam logic [11:0] RegRringBaseHi = 12'h28;
  localparam logic [11:0] RegRringLog2 = 12'h2C;
  localparam logic [11:0] RegRringWr = 12'h30;
  localparam logic [11:0] RegRringRd = 12'h34;
  localparam logic [11:0] RegCntDropped = 12'h48;
  localparam logic [11:0] RegCntDescError = 12'h4C;
  localparam logic [11:0] RegLastCell = 12'h60;
  localparam logic [31:0] IdValue = 32'h594B_5501;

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
  always @(posedge clk) reset_clocked <= !rst_n;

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
  logic [DataW-1:0] axi_rdata;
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
  logic [DataW-1:0] axi_wdata;
  logic [DataW/8-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [0:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;

  logic [NumCells-1:0] irq;

  ykp_ul_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite (apb_pwrite),
      .s_apb_paddr  (apb_paddr),
      .s_apb_pwdata (apb_pwdata),
      .s_apb_pstrb  (apb_pstrb),
      .s_apb_pprot  (apb_pprot),
      .s_apb_prdata (apb_prdata),
      .s_apb_pready (apb_pready),
      .s_apb_pslverr(apb_pslverr),
      .m_axi_awid   (axi_awid),
      .m_axi_awaddr (axi_awaddr),
      .m_axi_awlen  (axi_awlen),
      .m_axi_awsize (axi_awsize),
      .m_axi_awburst(axi_awburst),
      .m_axi_awlock (axi_awlock),
      .m_axi_awcache(axi_awcache),
      .m_axi_awprot (axi_awprot),
      .m_axi_awqos  (axi_awqos),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(axi_awready),
      .m_axi_wdata  (axi_wdata),
      .m_axi_wstrb  (axi_wstrb),
      .m_axi_wlast  (axi_wlast),
      .m_axi_wvalid (axi_wvalid),
      .m_axi_wready (axi_wready),
      .m_axi_bid    (axi_bid),
      .m_axi_bresp  (axi_bresp),
      .m_axi_bvalid (axi_bvalid),
      .m_axi_bready (axi_bready),
      .m_axi_arid   (axi_arid),
      .m_axi_araddr (axi_araddr),
      .m_axi_arlen  (axi_arlen),
      .m_axi_arsize (axi_arsize),
      .m_axi_arburst(axi_arburst),
      .m_axi_arlock (axi_arlock),
      .m_axi_arcache(axi_arcache),
      .m_axi_arprot (axi_arprot),
      .m_axi_arqos  (axi_arqos),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(axi_arready),
      .m_axi_rid    (axi_rid),
      .m_axi_rdata  (axi_rdata),
      .m_axi_rresp  (axi_rresp),
      .m_axi_rlast  (axi_rlast),
      .m_axi_rvalid (axi_rvalid),
      .m_axi_rready (axi_rready),
      .irq          (irq)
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

  ykp_tb_axi_mem #(
      .DataW    (DataW),
      .MaxReads (16),
      .MaxWrites(16)
  ) u_mem (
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

  ykp_tb_axi_chk #(
      .DataW       (DataW),
      .FixedLengths(0),
      .MaxReadLen  (MaxHostBeats - 1),
      .MaxWriteLen (MaxWriteBeats - 1),
      .ReadAlign   (BeatBytes),
      .WriteAlign  (BeatBytes)
  ) u_axi_chk (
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

  ykp_tb_watchdog u_watchdog (
      .clk  (clk),
      .cycle(cycle)
  );

  // reads by ID: grid bursts of at most one chunk, host reads of one descriptor or whole records
  a_grid_read_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid && axi_arid == 1'b0 |-> int'(axi_arlen) < MaxGridBeats)
  else check_fail($sformatf("AR: grid read of %0d beats", int'(axi_arlen) + 1));

  a_host_read_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid && axi_arid == 1'b1 |-> axi_arlen == 8'd0 || axi_arlen[1:0] == 2'b11)
  else check_fail($sformatf("AR: host read of %0d beats", int'(axi_arlen) + 1));

  // registered from reset, so quiet in the first cycle after it
  a_quiet_after_reset :
  assert property (@(posedge clk) rst_n && reset_clocked |->
                   !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready)
  else check_fail("AXI valid or ready output high in the first cycle after reset");

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |-> irq == '0)
  else check_fail("irq high in reset");

  // no port takes a transfer in reset. pready follows rst_n itself, while the AXI outputs are
  // registered, so they are checked from the second cycle of reset.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else check_fail("APB pready high while rst_n is low");

  a_axi_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |->
                   !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready)
  else check_fail("AXI valid or ready output high in reset");

  a_no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n && reset_clocked |->
                   !(axi_arvalid && axi_arready) && !(axi_rvalid && axi_rready)
                   && !(axi_awvalid && axi_awready) && !(axi_wvalid && axi_wready)
                   && !(axi_bvalid && axi_bready) && !(apb_psel && apb_penable && apb_pready))
  else check_fail("transfer completed in reset");

  // abort on a bus event, and the aborted cell run again with new rings
  int abort_cell;
  logic [39:0] abort_address;
  int unsigned abort_count;
  int unsigned abort_delay;
  int unsigned abort_hits;
  bit abort_on_address;
  bit abort_written;
  longint unsigned abort_done_cycle;
  bit cell_quiet;
  logic abort_line_q;
  string rerun_dir;
  int rerun_fd;
  bit rerun_active;
  bit reset_in_flight;

  // run settings
  string test_name;
  string case_dir;
  int unsigned seed;
  int unsigned poll_interval;
  longint unsigned reset_after;
  longint unsigned cycles_limit;
  int unsigned records_expected[NumCells];
  bit records_given[NumCells];
  bit count_dropped[NumCells];
  logic [39:0] dump_base[$];
  longint unsigned dump_bytes[$];

  // report rings as written by the host
  logic [39:0] rring_base[NumCells];
  int unsigned rring_log2[NumCells];
  longint unsigned prod_cycle[NumCells];
  bit prod_written[NumCells];

  // write bursts by ID, until their response
  typedef struct {
    logic [39:0] address;
    int unsigned beats;
    longint unsigned issued;
    longint unsigned number;
  } write_t;

  write_t writes_open[NumCells][$];

  // write data by burst number, which W and AW share because data follows the address order
  logic [DataW-1:0] write_data[longint unsigned][$];
  logic [DataW-1:0] w_beats[$];
  longint unsigned aw_number;
  longint unsigned w_number;
  int log_fd;
  int records_fd;
  int unsigned records_seen[NumCells];
  longint unsigned last_record_cycle[NumCells];
  longint unsigned item_cycles_max;
  longint unsigned item_cycles_min;

  // last AXI response of each cell, the cell taken from one address bit of the case's memory map
  int unsigned owner_bit;
  longint unsigned last_response[NumCells];
  int read_owner[2][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_owner[0].delete();
      read_owner[1].delete();
    end else begin
      if (axi_rvalid && axi_rready && axi_rlast && read_owner[axi_rid].size() != 0)
        last_response[read_owner[axi_rid].pop_front()] = cycle;
      if (axi_arvalid && axi_arready) begin
        read_owner[axi_arid].push_back(int'(axi_araddr[owner_bit]));
        if (log_fd != 0)
          $fdisplay(
              log_fd, "AR %0d %010h %0d %0d", axi_arid, axi_araddr, int'(axi_arlen) + 1, cycle
          );
      end
      if (axi_bvalid && axi_bready) last_response[axi_bid] = cycle;
    end
  end

  function automatic bit in_ring(int cell_id, logic [39:0] address);
    longint unsigned size = longint'(RecBytes) << (rring_log2[cell_id] > 12 ? 12 : rring_log2[cell_id]);
    return address >= rring_base[cell_id] && address < rring_base[cell_id] + size;
  endfunction

  // write responses and records, with their cycles
  always @(posedge clk) begin
    write_t burst;
    int owner;
    int fd;
    if (!rst_n) begin
      for (int c = 0; c < NumCells; c++) writes_open[c].delete();
      write_data.delete();
      w_beats.delete();
      aw_number = 0;
      w_number  = 0;
    end else begin
      if (axi_wvalid && axi_wready) begin
        w_beats.push_back(axi_wdata);
        if (axi_wlast) begin
          write_data[w_number] = w_beats;
          w_beats.delete();
          w_number++;
        end
      end
      if (axi_awvalid && axi_awready) begin
        burst.address = axi_awaddr;
        burst.beats   = int'(axi_awlen) + 1;
        burst.issued  = cycle;
        burst.number  = aw_number;
        aw_number++;
        writes_open[axi_awid].push_back(burst);
        if (log_fd != 0)
          $fdisplay(log_fd, "AW %0d %010h %0d %0d", axi_awid, axi_awaddr, burst.beats, cycle);
      end
      if (axi_bvalid && axi_bready) begin
        if (writes_open[axi_bid].size() == 0) begin
          check_fail($sformatf("B: response of ID %0d with no write outstanding", axi_bid));
        end else begin
          burst = writes_open[axi_bid].pop_front();
          if (log_fd != 0)
            $fdisplay(
                log_fd,
                "B %0d %010h %0d %0d %0d %016h",
                axi_bid,
                burst.address,
                burst.beats,
                axi_bresp,
                cycle,
                write_digest(burst.number)
            );
          owner = -1;
          for (int c = 0; c < NumCells; c++) if (in_ring(c, burst.address)) owner = c;
          if (owner >= 0) begin
            if (owner != int'(axi_bid) || burst.beats != 4) begin
              check_fail($sformatf(
                         "record write at 0x%010h: ID %0d, %0d beats; expected ID %0d, 4 beats",
                         burst.address,
                         axi_bid,
                         burst.beats,
                         owner
                         ));
            end
            if (axi_bresp == 2'b00 && write_data.exists(burst.number))
              note_record(owner, burst.address, write_data[burst.number][0]);
            // records of a cell run again after its abort go to the second run's file
            fd = rerun_active && owner == abort_cell ? rerun_fd : records_fd;
            if (fd != 0) begin
              $fwrite(fd, "%s%0d %010h", axi_bresp == 2'b00 ? "" : "E ", axi_bid, burst.address);
              for (int w = 0; w < 4; w++) begin
                $fwrite(
                    fd, " %032h", write_data.exists(burst.number
                    ) && write_data[burst.number].size() > w ? write_data[burst.number][w] : 128'h0);
              end
              $fwrite(fd, "\n");
            end
          end
          write_data.delete(burst.number);
        end
      end
    end
  end

  // FNV-1a over the 64-bit halves of the burst's beats, so the runner can check every output burst
  // against the model although the buffers are written again every subframe
  function automatic logic [63:0] write_digest(longint unsigned number);
    logic [63:0] digest = 64'hCBF2_9CE4_8422_2325;
    if (!write_data.exists(number)) return 64'h0;
    foreach (write_data[number][b]) begin
      digest = (digest ^ write_data[number][b][63:0]) * 64'h0000_0100_0000_01B3;
      digest = (digest ^ write_data[number][b][127:64]) * 64'h0000_0100_0000_01B3;
    end
    return digest;
  endfunction

  function automatic void note_record(int cell_id, logic [39:0] address, logic [127:0] word0);
    longint unsigned since;
    longint unsigned step;
    int unsigned kind;
    kind  = word0[23:16];
    since = prod_written[cell_id] ? cycle - prod_cycle[cell_id] : 0;
    step  = records_seen[cell_id] == 0 ? since : cycle - last_record_cycle[cell_id];
    if (log_fd != 0)
      $fdisplay(
          log_fd,
          "RECORD %0d %0d %0d %0d %0d %0d %0d %010h",
          cell_id,
          word0[15:0],
          kind,
          word0[51:48],
          word0[52],
          since,
          cycle,
          address
      );
    if (kind == 1) begin
      $display(
          "cell %0d item alloc %0d slot %0d status 0x%02h: record %0d cycles after DRING_PROD, %0d after the previous record",
          cell_id, word0[51:48], word0[52], word0[63:56], since, step);
      if (step > item_cycles_max) item_cycles_max = step;
      if (item_cycles_min == 0 || step < item_cycles_min) item_cycles_min = step;
    end else begin
      $display("cell %0d record type %0d sequence %0d: %0d cycles after DRING_PROD", cell_id, kind,
               word0[15:0], since);
    end
    records_seen[cell_id]++;
    last_record_cycle[cell_id] = cycle;
  endfunction

  // register map of the interface specification
  function automatic bit register_mapped(logic [11:0] address);
    if (address[1:0] != 2'b00) return 0;
    if (address == RegId) return 1;
    for (int c = 0; c < NumCells; c++) begin
      if (address >= CellBase[c] && address <= CellBase[c] + RegLastCell) return 1;
    end
    return 0;
  endfunction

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

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strobes);
    logic [31:0] merged = old_value;
    for (int b = 0; b < 4; b++) if (strobes[b]) merged[8*b+:8] = data[8*b+:8];
    return merged;
  endfunction

  // the bench follows the ring registers and the producer writes
  logic [31:0] rring_lo[NumCells];
  logic [31:0] rring_hi[NumCells];

  function automatic void track_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobes);
    for (int c = 0; c < NumCells; c++) begin
      if (address == CellBase[c] + RegRringBaseLo)
        rring_lo[c] = merge_bytes(rring_lo[c], data, strobes) & 32'hFFFF_FFC0;
      if (address == CellBase[c] + RegRringBaseHi)
        rring_hi[c] = merge_bytes(rring_hi[c], data, strobes) & 32'h0000_00FF;
      if (address == CellBase[c] + RegRringLog2)
        rring_log2[c] = merge_bytes(0, data, strobes) & 4'hF;
      rring_base[c] = {rring_hi[c][7:0], rring_lo[c]};
      if (address == CellBase[c] + RegDringProd) begin
        prod_cycle[c]   = cycle;
        prod_written[c] = 1;
        if (log_fd != 0) $fdisplay(log_fd, "PROD %0d %0d %0d", c, data[15:0], cycle);
      end
    end
  endfunction

  task automatic apply_reset(int unsigned length);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    for (int c = 0; c < NumCells; c++) begin
      rring_lo[c] = 0;
      rring_hi[c] = 0;
      rring_base[c] = 0;
      rring_log2[c] = 0;
      prod_written[c] = 0;
      records_seen[c] = 0;
    end
    // an APB access in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    reg_expect(RegId, IdValue, 32'hFFFF_FFFF, "in the first cycle after reset");
  endtask

  task automatic wait_cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // apb.txt and apb_end.txt
  typedef enum {
    CmdWrite,
    CmdRead,
    CmdWait
  } cmd_e;

  typedef struct {
    cmd_e kind;
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    longint unsigned count;
    int line;
  } cmd_t;

  function automatic bit load_script(string path, ref cmd_t script[$]);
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
      end else if (keyword == "WAIT") begin
        command.kind = CmdWait;
        fields = $sscanf(text, "WAIT %d", count) == 1 ? 1 : 0;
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

  task automatic run_script(string name, ref cmd_t script[$]);
    logic [31:0] data;
    foreach (script[k]) begin
      case (script[k].kind)
        CmdWrite: reg_write(script[k].address, script[k].data);
        CmdRead: begin
          reg_read(script[k].address, data);
          check_equal($sformatf(
                      "%s line %0d: read of 0x%03h", name, script[k].line, script[k].address),
                      data & script[k].mask, script[k].data & script[k].mask);
        end
        default:  wait_cycles(script[k].count);
      endcase
    end
  endtask

  // run.txt
  function automatic bit load_run(string path);
    int fd;
    int fields;
    string text;
    string keyword;
    longint unsigned value;
    int cell_id;
    int unsigned count;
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
      end else if (keyword == "RECORDS") begin
        fields = $sscanf(text, "RECORDS %d %d", cell_id, count) == 2 && cell_id >= 0 &&
            cell_id < NumCells;
        if (fields) begin
          records_expected[cell_id] = count;
          records_given[cell_id] = 1;
        end
      end else if (keyword == "COUNT_DROPPED") begin
        // the cell's records are complete when those written and those dropped reach RECORDS
        fields = $sscanf(text, "COUNT_DROPPED %d", cell_id) == 1 && cell_id >= 0 &&
            cell_id < NumCells;
        if (fields) count_dropped[cell_id] = 1;
      end else if (keyword == "DUMP") begin
        fields = $sscanf(text, "DUMP %h %d", address, value) == 2 && address % BeatBytes == 0;
        if (fields) begin
          dump_base.push_back(address);
          dump_bytes.push_back(value);
        end
      end else if (keyword == "AXI_READ_ERROR") begin
        fields = $sscanf(text, "AXI_READ_ERROR %h %h", address, resp) == 2;
        if (fields) u_mem.add_read_error(address, resp);
      end else if (keyword == "AXI_WRITE_ERROR") begin
        fields = $sscanf(text, "AXI_WRITE_ERROR %h %h", address, resp) == 2;
        if (fields) u_mem.add_write_error(address, resp);
      end else if (keyword == "AXI_READ_ERROR_BURST") begin
        fields = $sscanf(text, "AXI_READ_ERROR_BURST %d %d %h", cell_id, count, resp) == 3;
        if (fields) u_mem.add_read_error_burst(cell_id, count, resp);
      end else if (keyword == "AXI_WRITE_ERROR_BURST") begin
        fields = $sscanf(text, "AXI_WRITE_ERROR_BURST %d %d %h", cell_id, count, resp) == 3;
        if (fields) u_mem.add_write_error_burst(cell_id, count, resp);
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

  function automatic bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) return 0;
    $fclose(fd);
    return 1;
  endfunction

  // output buffers and rings for the checker
  function automatic void dump_memory(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      check_fail($sformatf("cannot write %s", path));
      return;
    end
    foreach (dump_base[k]) begin
      for (longint unsigned offset = 0; offset < dump_bytes[k]; offset += BeatBytes) begin
        logic [39:0] address = dump_base[k] + 40'(offset);
        $fdisplay(fd, "%010h %032h", address, u_mem.read_word(address));
      end
    end
    $fclose(fd);
  endfunction

  task automatic dump_registers(string path);
    logic [31:0] data;
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      check_fail($sformatf("cannot write %s", path));
      return;
    end
    for (int c = 0; c < NumCells; c++) begin
      logic [31:0] status;
      logic [31:0] enable;
      reg_read(CellBase[c] + RegIrqStatus, status);
      reg_read(CellBase[c] + RegIrqEnable, enable);
      check_equal($sformatf(
                  "cell %0d irq against IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", c, status, enable
                  ), irq[c], |(status & enable));
    end
    reg_read(RegId, data);
    $fdisplay(fd, "%03h %08h", RegId, data);
    for (int c = 0; c < NumCells; c++) begin
      for (int offset = 0; offset <= RegLastCell; offset += 4) begin
        reg_read(CellBase[c] + 12'(offset), data);
        $fdisplay(fd, "%03h %08h", CellBase[c] + 12'(offset), data);
      end
    end
    $fclose(fd);
  endtask

  function automatic bit records_done(int unsigned write_index[NumCells]);
    for (int c = 0; c < NumCells; c++) begin
      if (records_given[c] && write_index[c] < records_expected[c]) return 0;
    end
    return 1;
  endfunction

  // STATUS with the cycle of its sampling, for the descriptors-held check of the runner
  task automatic log_status(int cell_id);
    logic [31:0] data;
    longint unsigned sampled = cycle;
    reg_read(CellBase[cell_id] + RegStatus, data);
    if (log_fd != 0) $fdisplay(log_fd, "STATUS %0d %08h %0d", cell_id, data, sampled);
  endtask

  // poll RRING_WR until every cell has its records, or the reset or the watchdog comes first
  task automatic wait_records(longint unsigned started, output bit interrupted);
    logic [31:0] data;
    int unsigned write_index[NumCells];
    interrupted = 0;
    foreach (write_index[c]) write_index[c] = 0;
    forever begin
      for (int c = 0; c < NumCells; c++) begin
        if (!records_given[c]) continue;
        reg_read(CellBase[c] + RegRringWr, data);
        write_index[c] = data[15:0];
        if (count_dropped[c]) begin
          reg_read(CellBase[c] + RegCntDropped, data);
          write_index[c] += data[15:0];
        end
        log_status(c);
      end
      if (records_done(write_index)) break;
      if (u_watchdog.fired) break;
      if (reset_after != 0 && cycle - started >= reset_after) begin
        interrupted = 1;
        break;
      end
      wait_cycles(poll_interval);
    end
  endtask

  // abort of one cell in mid-traffic, while the other runs on
  int unsigned cycles_percent;
  int unsigned early_writes_min;
  longint unsigned abort_after;
  bit abort_running;

  task automatic abort_thread(longint unsigned started);
    logic [31:0] data;
    longint unsigned written;
    longint unsigned done;
    longint unsigned latest;
    abort_running = 1;
    while (cycle - started < abort_after) @(posedge clk);
    reg_write(CellBase[abort_cell] + RegCtrl, 32'h2);
    written = cycle;
    $display("[%0d] cell %0d abort written, %0d records so far", cycle, abort_cell,
             records_seen[abort_cell]);
    reg_write(CellBase[abort_cell] + RegCtrl, 32'h1);
    do begin
      wait_cycles(16);
      reg_read(CellBase[abort_cell] + RegCtrl, data);
    end while (data[1] && cycle - written < 200000);
    done   = cycle;
    latest = last_response[abort_cell] > written ? last_response[abort_cell] : written;
    $display(
        "[%0d] cell %0d abort seen done, %0d cycles after the abort write, %0d after the cell's last AXI response",
        cycle, abort_cell, done - written, done - last_response[abort_cell]);
    check_equal($sformatf("cell %0d CTRL after the abort", abort_cell), data, 0);
    check_true($sformatf(
               "cell %0d abort done within 4,096 cycles of the later of its write and the last response (%0d)",
               abort_cell,
               done - latest
               ), done - latest <= 4096 + 32);
    reg_expect(CellBase[abort_cell] + RegStatus, 0, 32'h0000_0003, "after the abort");
    reg_expect(CellBase[abort_cell] + RegIrqStatus, 32'h20, 32'h0000_0020, "abort done");
    abort_running = 0;
  endtask

  function automatic int unsigned reads_of_cell(int cell_id);
    int unsigned count = 0;
    for (int id = 0; id < 2; id++) begin
      for (int k = 0; k < read_owner[id].size(); k++) if (read_owner[id][k] == cell_id) count++;
    end
    return count;
  endfunction

  // trigger, first cycle of the abort, completion, and silence of the cell after it
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_line_q <= 1'b0;
    end else if (abort_cell >= 0) begin
      if (abort_on_address && axi_arvalid && axi_arready && axi_araddr == abort_address)
        abort_hits++;
      if (abort_on_address && axi_awvalid && axi_awready && axi_awaddr == abort_address)
        abort_hits++;
      abort_line_q <= u_dut.ctl.abort[abort_cell];
      if (u_dut.ctl.abort[abort_cell] && !abort_line_q && log_fd != 0)
        $fdisplay(
            log_fd,
            "ABORT_START %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            abort_cell,
            cycle,
            u_dut.ctl.rd_busy[abort_cell],
            u_dut.ctl.ref_busy[abort_cell],
            u_dut.ctl.chest_busy[abort_cell],
            u_dut.ctl.mmse_busy[abort_cell],
            u_dut.ctl.eq_busy[abort_cell],
            u_dut.ctl.wr_busy[abort_cell],
            reads_of_cell(
                abort_cell
            ),
            writes_open[abort_cell].size(),
            u_mem.reads_outstanding
        );
      if (abort_written && abort_done_cycle == 0 && irq[abort_cell]) begin
        abort_done_cycle = cycle;
        check_equal($sformatf("cell %0d reads outstanding at abort done", abort_cell),
                    reads_of_cell(abort_cell), 0);
        check_equal($sformatf("cell %0d writes outstanding at abort done", abort_cell),
                    writes_open[abort_cell].size(), 0);
        check_true($sformatf("cell %0d requests no read or write at abort done", abort_cell),
                   !(axi_arvalid && int'(axi_araddr[owner_bit]) == abort_cell)
                   && !(axi_awvalid && int'(axi_awid) == abort_cell));
      end
      if (cell_quiet && axi_arvalid && axi_arready && int'(axi_araddr[owner_bit]) == abort_cell)
        check_fail($sformatf("read of cell %0d at 0x%010h after abort done", abort_cell, axi_araddr
                   ));
      if (cell_quiet && axi_awvalid && axi_awready && int'(axi_awid) == abort_cell)
        check_fail($sformatf("write of cell %0d at 0x%010h after abort done", abort_cell, axi_awaddr
                   ));
    end
  end

  // abort at the abort_count-th read or write address equal to abort_address, then abort_delay
  // cycles; abort done is taken from irq, which only IRQ_STATUS bit 5 can raise from here on
  task automatic abort_stage_thread();
    logic [11:0] base = CellBase[abort_cell];
    longint unsigned written;
    longint unsigned latest;
    abort_running = 1;
    reg_write(base + RegIrqEnable, 32'h20);
    while (abort_hits < abort_count && !u_watchdog.fired) @(posedge clk);
    if (abort_hits < abort_count) begin
      check_fail($sformatf("abort trigger: 0x%010h seen %0d times", abort_address, abort_hits));
      abort_running = 0;
      return;
    end
    wait_cycles(abort_delay);
    // the abort wins over an enable in the same write
    reg_write(base + RegCtrl, 32'h3);
    written = cycle;
    abort_written = 1;
    $display("[%0d] cell %0d abort written, %0d records so far", cycle, abort_cell,
             records_seen[abort_cell]);
    reg_expect(base + RegCtrl, 32'h2, 32'h0000_0003, "during the abort");
    reg_expect(base + RegStatus, 32'h2, 32'h0000_0003, "during the abort");

    // an enable and a second abort during the abort are ignored
    reg_write(base + RegCtrl, 32'h1);
    reg_write(base + RegCtrl, 32'h3);
    while (abort_done_cycle == 0 && cycle - written < 400000) @(posedge clk);
    check_true($sformatf("cell %0d abort done raises irq", abort_cell), abort_done_cycle != 0);
    cell_quiet = 1;

    // irq rises in the cycle after IRQ_STATUS bit 5 is set
    latest = last_response[abort_cell] > written ? last_response[abort_cell] : written;
    $display(
        "[%0d] cell %0d abort done at cycle %0d, %0d cycles after the abort write, %0d after the later of it and the cell's last AXI response",
        cycle, abort_cell, abort_done_cycle, abort_done_cycle - written, abort_done_cycle - latest);
    check_true(
        $sformatf(
        "cell %0d abort done within 4,096 cycles (%0d)", abort_cell, abort_done_cycle - latest),
        abort_done_cycle - latest <= 4096 + 1);
    reg_expect(base + RegCtrl, 0, 32'hFFFF_FFFF, "after the abort");
    reg_expect(base + RegStatus, 0, 32'h0000_0003, "after the abort");
    reg_expect(base + RegIrqStatus, 32'h20, 32'h0000_0020, "abort done");
    if (log_fd != 0)
      $fdisplay(
          log_fd,
          "ABORT_DONE %0d %0d %0d %0d",
          abort_cell,
          written,
          abort_done_cycle,
          last_response[abort_cell]
      );
    wait_cycles(1000);
    if (rerun_dir != "") rerun_cell(abort_cell);
    abort_running = 0;
  endtask

  // run.txt of the second run: watchdog, records of the cell and dump regions only
  function automatic bit load_rerun(string path, int cell_id, ref longint unsigned limit,
                                    ref int unsigned wanted, ref logic [39:0] bases[$],
                                    ref longint unsigned sizes[$]);
    int fd;
    string text;
    string keyword;
    longint unsigned value;
    int number;
    int unsigned count;
    logic [39:0] address;
    bit ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      keyword = "";
      if ($sscanf(text, "%s", keyword) < 1 || keyword.len() == 0 || keyword[0] == "#") continue;
      ok = 0;
      if (keyword == "CYCLES") begin
        ok = $sscanf(text, "CYCLES %d", value) == 1;
        limit = value * cycles_percent / 100;
      end else if (keyword == "RECORDS") begin
        ok = $sscanf(text, "RECORDS %d %d", number, count) == 2 && number == cell_id;
        wanted = count;
      end else if (keyword == "DUMP") begin
        ok = $sscanf(text, "DUMP %h %d", address, value) == 2;
        bases.push_back(address);
        sizes.push_back(value);
      end
      if (!ok) begin
        check_fail($sformatf("%s: cannot use '%s'", path, text));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // The aborted cell gets the rings and work of the case in rerun_dir. Its descriptors are moved
  // to the ring slots that follow DRING_CONS, because the consumer index survives the abort, and
  // RRING_RD is set to RRING_WR as software does once it has read the first run's records.
  task automatic rerun_cell(int cell_id);
    cmd_t script[$];
    logic [11:0] base = CellBase[cell_id];
    logic [31:0] data;
    logic [15:0] consumed;
    logic [15:0] written;
    logic [39:0] ring;
    int unsigned ring_log2;
    logic [127:0] descriptors[$];
    logic [39:0] bases[$];
    longint unsigned sizes[$];
    longint unsigned limit;
    longint unsigned started;
    int unsigned wanted;
    int fd;

    limit = 0;
    wanted = 0;
    ring = 0;
    ring_log2 = 0;
    if (!load_script({rerun_dir, "/apb.txt"}, script)) return;
    if (!load_rerun({rerun_dir, "/run.txt"}, cell_id, limit, wanted, bases, sizes)) return;
    if (!u_mem.load({rerun_dir, "/mem.hex"})) return;
    reg_read(base + RegDringCons, data);
    consumed = data[15:0];
    reg_read(base + RegRringWr, data);
    written = data[15:0];
    if (log_fd != 0)
      $fdisplay(log_fd, "REENABLE %0d %0d %0d %0d", cell_id, cycle, consumed, written);
    $display("[%0d] cell %0d enabled again with new rings, DRING_CONS %0d, RRING_WR %0d", cycle,
             cell_id, consumed, written);
    rerun_fd = $fopen({rerun_dir, "/records.txt"}, "w");
    rerun_active = 1;
    cell_quiet = 0;
    reg_write(base + RegRringRd, 32'(written));
    foreach (script[k]) begin
      if (script[k].kind == CmdWrite) begin
        data = script[k].data;
        if (script[k].address == base + RegDringBaseLo) ring[31:0] = data & 32'hFFFF_FFF0;
        if (script[k].address == base + 12'h14) ring[39:32] = data[7:0];
        if (script[k].address == base + RegDringLog2) ring_log2 = data[3:0] > 12 ? 12 : data[3:0];
        if (script[k].address == base + RegDringProd) begin
          for (int n = 0; n < int'(data); n++)
          descriptors.push_back(u_mem.read_word(ring + 40'(BeatBytes * n)));
          foreach (descriptors[n]) begin
            u_mem.write_word(ring + 40'(BeatBytes * ((int'(consumed) + n) % (1 << ring_log2))),
                             descriptors[n]);
          end
          data = 32'(16'(consumed + data[15:0]));
        end
        reg_write(script[k].address, data);
      end else if (script[k].kind == CmdRead) begin
        reg_expect(script[k].address, script[k].data, script[k].mask, "second run");
      end else begin
        wait_cycles(script[k].count);
      end
    end

    started = cycle;
    do begin
      wait_cycles(64);
      reg_read(base + RegRringWr, data);
    end while (data[15:0] != 16'(written + wanted) && cycle - started < limit);
    check_equal($sformatf("cell %0d RRING_WR after the second run", cell_id), data[15:0],
                16'(written + wanted));
    wait_cycles(2048);
    reg_expect(base + RegRringWr, 32'(16'(written + wanted)), 32'h0000_FFFF,
               "after the second run's quiet period");
    reg_write(base + RegCtrl, 32'h0);

    // outputs and ring of the second run
    fd = $fopen({rerun_dir, "/dump.hex"}, "w");
    if (fd == 0) begin
      check_fail($sformatf("cannot write %s/dump.hex", rerun_dir));
    end else begin
      foreach (bases[k]) begin
        for (longint unsigned offset = 0; offset < sizes[k]; offset += BeatBytes) begin
          $fdisplay(fd, "%010h %032h", bases[k] + 40'(offset), u_mem.read_word(
                    bases[k] + 40'(offset)));
        end
      end
      $fclose(fd);
    end
    rerun_active = 0;
    $fclose(rerun_fd);
    rerun_fd = 0;
  endtask

  // reset at a cycle with a read burst and a write burst outstanding, and an APB write while
  // rst_n is low, which must not be taken
  task automatic reset_with_bursts_in_flight();
    longint unsigned waited = cycle;
    int unsigned reads;
    int unsigned writes;
    do begin
      @(negedge clk);
      reads  = u_mem.reads_outstanding;
      writes = writes_open[0].size() + writes_open[1].size();
    end while ((reads == 0 || writes == 0) && cycle - waited < 400000);
    check_true($sformatf(
               "a read burst and a write burst outstanding at the reset (%0d, %0d)", reads, writes),
               reads != 0 && writes != 0);
    rst_n = 1'b0;
    if (log_fd != 0) $fdisplay(log_fd, "RESET_IN_FLIGHT %0d %0d %0d", cycle, reads, writes);
    $display("[%0d] reset with %0d read and %0d write bursts outstanding", cycle, reads, writes);
    reg_write(CellBase[0] + RegIrqEnable, 32'h3F);
  endtask

  task automatic test_case();
    cmd_t script[$];
    cmd_t closing[$];
    bit interrupted;
    bit have_closing;
    logic [31:0] data;
    longint unsigned started;
    ykp_tb_rng rng = new(seed ^ 32'h5a5a);

    if (case_dir == "") begin
      check_fail("no +case_dir given");
      return;
    end
    if (!load_run({case_dir, "/run.txt"})) return;
    cycles_limit = cycles_limit * cycles_percent / 100;
    if (!load_script({case_dir, "/apb.txt"}, script)) return;
    have_closing = file_exists({case_dir, "/apb_end.txt"});
    if (have_closing && !load_script({case_dir, "/apb_end.txt"}, closing)) return;
    if (!u_mem.load({case_dir, "/mem.hex"})) return;
    log_fd = $fopen({case_dir, "/axi_log.txt"}, "w");
    records_fd = $fopen({case_dir, "/records.txt"}, "w");
    $display("case %s: watchdog %0d cycles, records %0d and %0d", case_dir, cycles_limit,
             records_expected[0], records_expected[1]);

    apply_reset(2 + rng.below(8));
    started = cycle;
    u_watchdog.arm(cycles_limit, "expected records");
    run_script("apb.txt", script);
    if (abort_cell >= 0) begin
      records_given[abort_cell] = 0;
      fork
        if (abort_on_address) abort_stage_thread();
        else abort_thread(started);
      join_none
      #1;
    end
    wait_records(started, interrupted);
    while (abort_running && !u_watchdog.fired) @(posedge clk);

    // reset in mid-traffic, then the whole case again from a fresh memory image
    if (interrupted) begin
      if (reset_in_flight) reset_with_bursts_in_flight();
      $display("[%0d] reset in mid-traffic, %0d and %0d records written so far", cycle,
               records_seen[0], records_seen[1]);
      u_watchdog.disarm();
      apply_reset(2 + rng.below(8));
      if (reset_in_flight)
        reg_expect(CellBase[0] + RegIrqEnable, 0, 32'hFFFF_FFFF, "written in reset");
      for (int c = 0; c < NumCells; c++) begin
        reg_expect(CellBase[c] + RegCtrl, 0, 32'hFFFF_FFFF, "after the reset");
        reg_expect(CellBase[c] + RegRringWr, 0, 32'hFFFF_FFFF, "after the reset");
        reg_expect(CellBase[c] + RegDringCons, 0, 32'hFFFF_FFFF, "after the reset");
      end
      if (!u_mem.load({case_dir, "/mem.hex"})) return;
      if (log_fd != 0) $fdisplay(log_fd, "RESET %0d", cycle);
      if (records_fd != 0) $fclose(records_fd);
      records_fd = $fopen({case_dir, "/records.txt"}, "w");
      reset_after = 0;
      item_cycles_max = 0;
      item_cycles_min = 0;
      started = cycle;
      u_watchdog.arm(cycles_limit, "expected records after the reset");
      run_script("apb.txt", script);
      wait_records(started, interrupted);
    end
    check_true("every expected record written before the watchdog", !u_watchdog.fired);
    u_watchdog.disarm();

    // quiet period: no extra record, nothing outstanding
    wait_cycles(2048);
    for (int c = 0; c < NumCells; c++) begin
      if (!records_given[c] || count_dropped[c]) continue;
      reg_expect(CellBase[c] + RegRringWr, records_expected[c], 32'h0000_FFFF, $sformatf(
                 "cell %0d RRING_WR at the end", c));
    end
    check_equal("AXI reads outstanding at the end", u_mem.reads_outstanding, 0);
    check_equal("AXI writes outstanding at the end", u_mem.write_count(), 0);
    if (have_closing) run_script("apb_end.txt", closing);
    dump_memory({case_dir, "/dump.hex"});
    dump_registers({case_dir, "/regs.txt"});
    if (item_cycles_max != 0)
      $display("item cycles between records: %0d to %0d", item_cycles_min, item_cycles_max);
    $display("case: %0d write bursts with their last data beat ahead of their address",
             u_axi_chk.early_write_bursts);
    if (early_writes_min != 0)
      check_true($sformatf("at least %0d write bursts with their data ahead of their address",
                           early_writes_min), u_axi_chk.early_write_bursts >= early_writes_min);
    if (log_fd != 0) $fclose(log_fd);
    if (records_fd != 0) $fclose(records_fd);
    log_fd = 0;
    records_fd = 0;
  endtask

  // registers of the interface specification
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
    add_reg("ID", RegId, AccRo, IdValue, 32'h0);
    for (int c = 0; c < NumCells; c++) begin
      logic [11:0] b = CellBase[c];
      string p = $sformatf("cell %0d ", c);
      add_reg({p, "CTRL"}, b + 12'h00, AccCtrl, 0, 32'h1);
      add_reg({p, "STATUS"}, b + 12'h04, AccRo, 0, 32'h0);
      add_reg({p, "IRQ_STATUS"}, b + 12'h08, AccW1c, 0, 32'h0);
      add_reg({p, "IRQ_ENABLE"}, b + 12'h0C, AccRw, 0, 32'h0000_003F);
      add_reg({p, "DRING_BASE_LO"}, b + 12'h10, AccRw, 0, 32'hFFFF_FFF0);
      add_reg({p, "DRING_BASE_HI"}, b + 12'h14, AccRw, 0, 32'h0000_00FF);
      add_reg({p, "DRING_LOG2"}, b + 12'h18, AccRw, 0, 32'h0000_000F);
      add_reg({p, "DRING_PROD"}, b + 12'h1C, AccRw, 0, 32'h0000_FFFF);
      add_reg({p, "DRING_CONS"}, b + 12'h20, AccRo, 0, 32'h0);
      add_reg({p, "RRING_BASE_LO"}, b + 12'h24, AccRw, 0, 32'hFFFF_FFC0);
      add_reg({p, "RRING_BASE_HI"}, b + 12'h28, AccRw, 0, 32'h0000_00FF);
      add_reg({p, "RRING_LOG2"}, b + 12'h2C, AccRw, 0, 32'h0000_000F);
      add_reg({p, "RRING_WR"}, b + 12'h30, AccRo, 0, 32'h0);
      add_reg({p, "RRING_RD"}, b + 12'h34, AccRw, 0, 32'h0000_FFFF);
      add_reg({p, "BUDGET"}, b + 12'h38, AccRw, 32'd80000, 32'h000F_FFFF);
      add_reg({p, "WEIGHT"}, b + 12'h3C, AccRw, 1, 32'h0000_000F);
      add_reg({p, "NOISE_FLOOR"}, b + 12'h40, AccRw, 32'h100, 32'hFFFF_FFFF);
      add_reg({p, "CNT_ITEMS"}, b + 12'h44, AccClear, 0, 32'h0);
      add_reg({p, "CNT_DROPPED"}, b + 12'h48, AccClear, 0, 32'h0);
      add_reg({p, "CNT_DESC_ERROR"}, b + 12'h4C, AccClear, 0, 32'h0);
      add_reg({p, "CNT_ALLOC_ERROR"}, b + 12'h50, AccClear, 0, 32'h0);
      add_reg({p, "CNT_RD_ERROR"}, b + 12'h54, AccClear, 0, 32'h0);
      add_reg({p, "CNT_WR_ERROR"}, b + 12'h58, AccClear, 0, 32'h0);
      add_reg({p, "CNT_RPT_ERROR"}, b + 12'h5C, AccClear, 0, 32'h0);
      add_reg({p, "CNT_EXPIRED"}, b + 12'h60, AccClear, 0, 32'h0);
    end
  endfunction

  task automatic expect_reset_values(string when);
    foreach (regs[i])
      reg_expect(regs[i].address, regs[i].reset, 32'hFFFF_FFFF, {regs[i].name, when});
  endtask

  // irq may be registered from IRQ_STATUS, so it is sampled a cycle after the access
  task automatic settle();
    repeat (2) @(posedge clk);
    #1;
  endtask

  task automatic wait_ctrl_idle(int cell_id, longint unsigned limit);
    logic [31:0] data;
    longint unsigned started = cycle;
    do begin
      reg_read(CellBase[cell_id] + RegCtrl, data);
    end while (data[1] && cycle - started < limit);
    check_true($sformatf("cell %0d abort done within %0d cycles", cell_id, limit), !data[1]);
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic [11:0] unlisted[9] = '{
        12'h004,
        12'h008,
        12'h0FC,
        12'h164,
        12'h1FC,
        12'h264,
        12'h300,
        12'h800,
        12'hFFC
    };
    logic [11:0] misaligned[6] = '{12'h001, 12'h002, 12'h003, 12'h111, 12'h13E, 12'h203};
    logic [39:0] ring = 40'h00_0000_4000;

    build_register_map();
    apply_reset(4);
    expect_reset_values(" after reset");

    // unlisted and misaligned addresses
    foreach (unlisted[k]) begin
      reg_expect(unlisted[k], 0, 32'hFFFF_FFFF, "unlisted");
      reg_write(unlisted[k], 32'hFFFF_FFFF);
    end
    foreach (misaligned[k]) begin
      reg_expect(misaligned[k], 0, 32'hFFFF_FFFF, "misaligned");
      reg_write(misaligned[k], 32'hFFFF_FFFF);
    end
    expect_reset_values(" after refused writes");

    // read-only registers ignore writes without an error
    foreach (regs[i]) begin
      if (regs[i].access != AccRo) continue;
      reg_write(regs[i].address, ~regs[i].reset);
      reg_expect(regs[i].address, regs[i].reset, 32'hFFFF_FFFF, {regs[i].name, " after a write"});
    end

    // read-write fields, reserved bits and byte strobes
    foreach (regs[i]) begin
      if (regs[i].access != AccRw) continue;
      reg_write(regs[i].address, 32'hFFFF_FFFF);
      reg_expect(regs[i].address, regs[i].mask, 32'hFFFF_FFFF, {regs[i].name, " all ones"});
      reg_write(regs[i].address, 32'h0);
      reg_expect(regs[i].address, 0, 32'hFFFF_FFFF, {regs[i].name, " zero"});
      for (int b = 0; b < 4; b++) begin
        reg_write(regs[i].address, 32'hA5C3_5A3C, 4'(1 << b));
        data = 32'hA5C3_5A3C & (32'hFF << (8 * b));
        reg_expect(regs[i].address, 0, 32'hFFFF_FFFF & ~(32'hFF << (8 * b)), {
                   regs[i].name, " other bytes"});
        reg_expect(regs[i].address, data & regs[i].mask, 32'hFF << (8 * b), {
                   regs[i].name, $sformatf(" byte %0d", b)});
        reg_write(regs[i].address, 32'h0);
      end
      reg_write(regs[i].address, regs[i].reset);
    end
    expect_reset_values(" after the read-write sweep");

    // enable with nothing pending: no fetch
    for (int c = 0; c < NumCells; c++) begin
      reg_write(CellBase[c] + RegCtrl, 32'h1);
      reg_expect(CellBase[c] + RegCtrl, 32'h1, 32'hFFFF_FFFF, "enabled");
      reg_expect(CellBase[c] + RegStatus, 32'h1, 32'hFFFF_FFFF, "enabled");
      wait_cycles(100);
      reg_expect(CellBase[c] + RegDringCons, 0, 32'hFFFF_FFFF, "with nothing pending");
      reg_write(CellBase[c] + RegCtrl, 32'h0);
      reg_expect(CellBase[c] + RegStatus, 32'h0, 32'hFFFF_FFFF, "disabled");
    end
    check_equal("AXI reads with nothing pending", u_axi_chk.ar_total, 0);

    // abort of an idle cell sets abort done, W1C clears it, irq follows the enable
    reg_write(CellBase[1] + RegIrqEnable, 32'h20);
    reg_write(CellBase[1] + RegCtrl, 32'h3);
    wait_ctrl_idle(1, 4096);
    reg_expect(CellBase[1] + RegCtrl, 0, 32'hFFFF_FFFF, "after the abort");
    reg_expect(CellBase[1] + RegIrqStatus, 32'h20, 32'hFFFF_FFFF, "abort done");
    reg_expect(CellBase[0] + RegIrqStatus, 0, 32'hFFFF_FFFF, "other cell");
    settle();
    check_equal("irq after the abort", irq, 2'b10);
    reg_write(CellBase[1] + RegIrqStatus, 32'h1F);
    reg_expect(CellBase[1] + RegIrqStatus, 32'h20, 32'hFFFF_FFFF, "after writing other bits");
    reg_write(CellBase[1] + RegIrqStatus, 32'h20);
    reg_expect(CellBase[1] + RegIrqStatus, 0, 32'hFFFF_FFFF, "after the clear");
    settle();
    check_equal("irq after the clear", irq, 2'b00);
    reg_write(CellBase[1] + RegIrqEnable, 32'h0);

    // an invalid descriptor: error record, counter, consumer index, interrupt
    for (int w = 0; w < 4; w++) u_mem.write_word(ring + 40'(BeatBytes * w), 128'h0);
    u_mem.write_word(40'h00_0000_8000, 128'h0);
    reg_write(CellBase[0] + RegDringBaseLo, 32'h0000_8000);
    reg_write(CellBase[0] + RegDringLog2, 32'h1);
    reg_write(CellBase[0] + RegRringBaseLo, ring[31:0]);
    reg_write(CellBase[0] + RegRringLog2, 32'h2);
    reg_write(CellBase[0] + RegIrqEnable, 32'h02);
    reg_write(CellBase[0] + RegDringProd, 32'h1);
    reg_write(CellBase[0] + RegCtrl, 32'h1);
    wait_cycles(2000);
    reg_expect(CellBase[0] + RegDringCons, 1, 32'hFFFF_FFFF, "after the invalid descriptor");
    reg_expect(CellBase[0] + RegRringWr, 1, 32'hFFFF_FFFF, "after the invalid descriptor");
    reg_expect(CellBase[0] + RegCntDescError, 1, 32'hFFFF_FFFF, "after the invalid descriptor");
    reg_expect(CellBase[0] + RegIrqStatus, 32'h02, 32'h0000_003F, "after the invalid descriptor");
    settle();
    check_equal("irq after the invalid descriptor", irq, 2'b01);
    for (int w = 0; w < 4; w++) begin
      logic [127:0] word = u_mem.read_word(ring + 40'(BeatBytes * w));
      check_equal($sformatf("descriptor error record word %0d low", w), word[63:0],
                  w == 0 ? 64'h0100_0000_0003_0000 : 64'h0);
      check_equal($sformatf("descriptor error record word %0d high", w), word[127:64], 64'h0);
    end

    // counters clear on any write, whatever its strobes
    reg_write(CellBase[0] + RegCntDescError, 32'h0, 4'h0);
    reg_expect(CellBase[0] + RegCntDescError, 0, 32'hFFFF_FFFF, "after the clear");
    reg_write(CellBase[0] + RegIrqStatus, 32'h3F);
    settle();
    check_equal("irq after the clear", irq, 2'b00);
    reg_write(CellBase[0] + RegCtrl, 32'h0);

    // reset: every register back to its reset value, an access in the first cycle after it
    apply_reset(3);
    expect_reset_values(" after the second reset");
  endtask

  // interrupts, sticky status and counters of each cell with descriptors that need no grid: a fetch
  // read error, an allocation that breaks L <= G, a lost record write and a full ring
  function automatic logic [127:0] irq_descriptor(logic [39:0] table_address, int unsigned count,
                                                  logic [15:0] tag);
    logic [127:0] word = '0;
    word[39:0] = 40'h00_0010_0000;
    word[63:40] = 24'd19200;
    word[103:64] = table_address;
    word[108:104] = 5'(count);
    word[127:112] = tag;
    return word;
  endfunction

  task automatic wait_reg(logic [11:0] address, logic [31:0] expected, logic [31:0] mask,
                          string what);
    logic [31:0] data;
    longint unsigned started = cycle;
    do begin
      wait_cycles(32);
      reg_read(address, data);
    end while ((data & mask) != (expected & mask) && cycle - started < 20000);
    check_equal($sformatf("read of 0x%03h %s", address, what), data & mask, expected & mask);
  endtask

  task automatic irq_expect(int c, logic [31:0] enable, logic expected, string what);
    reg_write(CellBase[c] + RegIrqEnable, enable);
    settle();
    check_equal($sformatf("irq[%0d] with IRQ_ENABLE 0x%02h %s", c, enable, what), irq[c], expected);
    check_equal($sformatf("irq[%0d] %s", 1 - c, what), irq[1-c], 1'b0);
  endtask

  task automatic check_record(int slot, int unsigned number, int unsigned kind, logic overflow,
                              logic [15:0] tag, logic [7:0] status, logic [15:0] index);
    logic [127:0] word = u_mem.read_word(40'h00_0000_4000 + 40'(RecBytes * slot));
    string what = $sformatf("record in slot %0d", slot);
    check_equal({what, " sequence"}, word[15:0], number);
    check_equal({what, " type"}, word[23:16], kind);
    check_equal({what, " overflow"}, word[24], overflow);
    check_equal({what, " tag"}, word[47:32], tag);
    check_equal({what, " status"}, word[63:56], status);
    if (kind != 1) check_equal({what, " index"}, word[111:96], index);
  endtask

  task automatic irq_cell(int c);
    logic [ 11:0] b = CellBase[c];
    logic [ 39:0] dring = 40'h00_0000_8000;
    logic [ 39:0] rring = 40'h00_0000_4000;
    logic [ 39:0] table_address = 40'h00_0000_C000;
    logic [127:0] alloc_word;

    // an allocation of 4 resource blocks with two layers at G = 1, so L > G
    alloc_word = '0;
    alloc_word[46:40] = 7'd4;
    alloc_word[50:48] = 3'd2;
    alloc_word[54:52] = 3'd1;
    alloc_word[59:56] = 4'd3;
    u_mem.write_word(table_address, '0);
    u_mem.write_word(table_address + 16, alloc_word);
    alloc_word = '0;
    alloc_word[23:20] = 4'd6;
    alloc_word[42:32] = 11'd1;
    alloc_word[58:48] = 11'd47;
    u_mem.write_word(table_address + 32, alloc_word);
    u_mem.write_word(table_address + 48, alloc_word);
    for (int k = 0; k < 4; k++) u_mem.write_word(dring + 40'(BeatBytes * k), '0);
    for (int k = 0; k < 16; k++) u_mem.write_word(rring + 40'(BeatBytes * k), '1);

    u_mem.clear_errors();
    apply_reset(4);
    reg_write(b + RegDringBaseLo, dring[31:0]);
    reg_write(b + RegDringLog2, 32'h2);
    reg_write(b + RegRringBaseLo, rring[31:0]);
    reg_write(b + RegRringLog2, 32'h2);

    // fetch read error: disabled, not consumed, sticky STATUS bit 2
    u_mem.add_read_error(dring, 2'b10);
    reg_write(b + RegDringProd, 32'h1);
    reg_write(b + RegCtrl, 32'h1);
    wait_reg(b + RegCtrl, 0, 32'hFFFF_FFFF, "after the fetch read error");
    reg_expect(b + RegStatus, 32'h04, 32'h0000_003F, "after the fetch read error");
    reg_expect(b + RegIrqStatus, 32'h04, 32'hFFFF_FFFF, "after the fetch read error");
    reg_expect(b + RegDringCons, 0, 32'hFFFF_FFFF, "after the fetch read error");
    irq_expect(c, 32'h00, 1'b0, "fetch error, none enabled");
    irq_expect(c, 32'h04, 1'b1, "fetch error enabled");
    irq_expect(c, 32'h3B, 1'b0, "fetch error masked");

    // W1C acts on byte 0 only and on the bits written with 1
    reg_write(b + RegIrqStatus, 32'h0000_0404, 4'b0010);
    reg_expect(b + RegIrqStatus, 32'h04, 32'hFFFF_FFFF, "after a write without strobe 0");
    reg_write(b + RegIrqStatus, 32'h3B);
    reg_expect(b + RegIrqStatus, 32'h04, 32'hFFFF_FFFF, "after writing the other bits");
    reg_write(b + RegIrqStatus, 32'h04);
    reg_expect(b + RegIrqStatus, 0, 32'hFFFF_FFFF, "after the clear");

    // the enable clears STATUS bit 2, and the descriptor is fetched again
    u_mem.clear_errors();
    u_mem.write_word(dring, irq_descriptor(table_address, 1, 16'h0A01));
    reg_write(b + RegCtrl, 32'h1);
    reg_expect(b + RegStatus, 32'h01, 32'h0000_000F, "after the enable");
    wait_reg(b + RegRringWr, 3, 32'hFFFF_FFFF, "after the invalid allocation");
    reg_expect(b + RegDringCons, 1, 32'hFFFF_FFFF, "after the invalid allocation");
    reg_expect(b + RegIrqStatus, 32'h03, 32'hFFFF_FFFF, "summary and error");
    reg_expect(b + 12'h50, 2, 32'hFFFF_FFFF, "CNT_ALLOC_ERROR");
    reg_expect(b + 12'h44, 0, 32'hFFFF_FFFF, "CNT_ITEMS");
    check_record(0, 0, 1, 0, 16'h0A01, 8'h01, 0);
    check_record(1, 1, 1, 0, 16'h0A01, 8'h01, 0);
    check_record(2, 2, 2, 0, 16'h0A01, 8'h00, 0);
    alloc_word = u_mem.read_word(rring + 128);
    check_equal("summary counts", alloc_word[95:64], 32'h0002_0000);
    irq_expect(c, 32'h01, 1'b1, "summary enabled");
    irq_expect(c, 32'h02, 1'b1, "error enabled");
    irq_expect(c, 32'h3C, 1'b0, "summary and error masked");
    reg_write(b + RegIrqStatus, 32'h3F);
    reg_expect(b + RegIrqStatus, 0, 32'hFFFF_FFFF, "after clearing all");

    // a lost record: STATUS and IRQ_STATUS bit 3, the write index stays
    u_mem.add_write_error(rring + 40'(RecBytes * 3), 2'b10);
    u_mem.write_word(dring + 16, irq_descriptor(table_address, 0, 16'h0A02));
    reg_write(b + RegDringProd, 32'h2);
    wait_reg(b + 12'h5C, 1, 32'hFFFF_FFFF, "CNT_RPT_ERROR after the lost record");
    wait_cycles(200);
    reg_expect(b + RegStatus, 32'h09, 32'h0000_003F, "after the lost record");
    reg_expect(b + RegIrqStatus, 32'h0A, 32'hFFFF_FFFF, "after the lost record");
    reg_expect(b + RegRringWr, 3, 32'hFFFF_FFFF, "after the lost record");
    reg_expect(b + RegCntDescError, 1, 32'hFFFF_FFFF, "after the lost record");
    irq_expect(c, 32'h08, 1'b1, "report error enabled");
    reg_write(b + RegCtrl, 32'h1);
    reg_expect(b + RegStatus, 32'h01, 32'h0000_003F, "after the enable");
    reg_expect(b + RegIrqStatus, 32'h0A, 32'hFFFF_FFFF, "after the enable");
    reg_write(b + RegIrqStatus, 32'h0A);

    // a full ring drops the summary, so no summary interrupt; the next record carries the flag
    u_mem.write_word(dring + 32, irq_descriptor(table_address, 1, 16'h0A03));
    reg_write(b + RegDringProd, 32'h3);
    wait_reg(b + RegCntDropped, 2, 32'hFFFF_FFFF, "after the full ring");
    wait_cycles(200);
    reg_expect(b + RegRringWr, 4, 32'hFFFF_FFFF, "with the ring full");
    reg_expect(b + RegIrqStatus, 32'h12, 32'hFFFF_FFFF, "after the drops");
    reg_expect(b + 12'h50, 4, 32'hFFFF_FFFF, "CNT_ALLOC_ERROR with a dropped item record");
    check_record(3, 4, 1, 0, 16'h0A03, 8'h01, 0);
    irq_expect(c, 32'h10, 1'b1, "dropped enabled");
    reg_write(b + RegRringRd, 32'h4);
    u_mem.write_word(dring + 48, irq_descriptor(table_address, 0, 16'h0A04));
    reg_write(b + RegDringProd, 32'h4);
    wait_reg(b + RegRringWr, 5, 32'hFFFF_FFFF, "after the ring was read");
    check_record(0, 7, 3, 1, 16'h0A04, 8'h01, 3);
    reg_expect(b + RegCntDescError, 2, 32'hFFFF_FFFF, "after the second invalid descriptor");
    reg_expect(b + RegStatus, 32'h01, 32'h0000_003F, "at the end");

    // any write clears a counter; the other cell saw nothing
    reg_write(b + RegCntDropped, 32'h0, 4'h1);
    reg_expect(b + RegCntDropped, 0, 32'hFFFF_FFFF, "after the clear");
    reg_expect(CellBase[1-c] + RegIrqStatus, 0, 32'hFFFF_FFFF, "of the other cell");
    reg_expect(CellBase[1-c] + RegStatus, 0, 32'hFFFF_FFFF, "of the other cell");
    reg_expect(CellBase[1-c] + RegRringWr, 0, 32'hFFFF_FFFF, "of the other cell");
  endtask

  task automatic test_irq();
    for (int c = 0; c < NumCells; c++) irq_cell(c);
  endtask

  // channel estimate probe: every chan beat that the weight unit takes, written to the file that
  // +chan_probe names as cell, first, last, sigma, scale and chan[a][l] (Q and I) for a = 0..3, l = 0..3
  int chan_fd;
  string chan_path;

  initial begin
    chan_fd = 0;
    if ($value$plusargs("chan_probe=%s", chan_path)) chan_fd = $fopen(chan_path, "w");
  end

  always @(posedge clk) begin
    if (chan_fd != 0 && rst_n && u_dut.channel.valid && u_dut.channel.ready) begin
      string line;
      line = $sformatf("%0d %0d %0d %06x %0d", u_dut.channel.cell_id, u_dut.channel.first,
                       u_dut.channel.last, u_dut.channel.sigma, $signed(u_dut.channel.scale));
      for (int a = 0; a < 4; a++) begin
        for (int l = 0; l < 4; l++) line = {line, $sformatf(" %08x", u_dut.channel.chan[a][l])};
      end
      $fdisplay(chan_fd, "%s", line);
      $fflush(chan_fd);
    end
  end

  // main
  initial begin
    int unsigned ready_percent;
    int unsigned valid_percent;
    int unsigned latency;
    int unsigned interleave;

    #1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("poll=%d", poll_interval)) poll_interval = 256;
    if (!$value$plusargs("reset_after=%d", reset_after)) reset_after = 0;
    if (!$value$plusargs("axi_ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("axi_valid=%d", valid_percent)) valid_percent = 80;
    if (!$value$plusargs("axi_latency=%d", latency)) latency = 100;
    if (!$value$plusargs("axi_interleave=%d", interleave)) interleave = 1;
    if (!$value$plusargs("abort_cell=%d", abort_cell)) abort_cell = -1;
    if (!$value$plusargs("abort_after=%d", abort_after)) abort_after = 20000;
    abort_on_address = $value$plusargs("abort_address=%h", abort_address);
    if (!$value$plusargs("abort_count=%d", abort_count)) abort_count = 1;
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 0;
    if (!$value$plusargs("rerun_dir=%s", rerun_dir)) rerun_dir = "";
    if (!$value$plusargs("reset_in_flight=%d", reset_in_flight)) reset_in_flight = 0;
    abort_hits = 0;
    abort_written = 0;
    abort_done_cycle = 0;
    cell_quiet = 0;
    rerun_fd = 0;
    rerun_active = 0;
    if (!$value$plusargs("owner_bit=%d", owner_bit)) owner_bit = 27;
    if (!$value$plusargs("cycles_percent=%d", cycles_percent)) cycles_percent = 100;
    if (!$value$plusargs("early_writes_min=%d", early_writes_min)) early_writes_min = 0;
    abort_running = 0;
    log_fd = 0;
    records_fd = 0;
    aw_number = 0;
    w_number = 0;
    cycles_limit = 0;
    item_cycles_max = 0;
    item_cycles_min = 0;
    for (int c = 0; c < NumCells; c++) begin
      records_expected[c] = 0;
      records_given[c] = 0;
      count_dropped[c] = 0;
      rring_lo[c] = 0;
      rring_hi[c] = 0;
      rring_base[c] = 0;
      rring_log2[c] = 0;
      prod_cycle[c] = 0;
      prod_written[c] = 0;
      records_seen[c] = 0;
      last_record_cycle[c] = 0;
      last_response[c] = 0;
    end
    u_mem.configure(seed, ready_percent, valid_percent, latency);
    u_mem.set_interleave(interleave != 0);
    $display("test %s, seed %0d, AXI ready %0d%%, valid %0d%%, latency up to %0d, interleave %0d",
             test_name, seed, ready_percent, valid_percent, latency, interleave);

    case (test_name)
      "case":  test_case();
      "regs":  test_regs();
      "irq":   test_irq();
      default: check_fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (10) @(posedge clk);
    $display("%0d passed, %0d failed", passed_count, failed_count);
    $finish;
  end

endmodule
