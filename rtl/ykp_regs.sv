module ykp_regs
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                apb_psel,
    input  logic                apb_penable,
    input  logic                apb_pwrite,
    input  logic [ApbAddrW-1:0] apb_paddr,
    input  logic [ApbDataW-1:0] apb_pwdata,
    input  logic [         3:0] apb_pstrb,
    output logic [ApbDataW-1:0] apb_prdata,
    output logic                apb_pready,
    output logic                apb_pslverr,

    input logic [NumLanes-1:0] lane_error,
    input logic [NumCells-1:0] stream_error,
    input logic [NumCells-1:0] overrun,
    input logic [NumCells-1:0] rpt_written,
    input logic [NumCells-1:0] rpt_dropped,
    input logic [NumCells-1:0] rpt_axi_error,
    input logic [NumCells-1:0] expired,
    input logic [NumCells-1:0] desc_error,
    input logic [NumCells-1:0] read_error,
    input logic [NumCells-1:0] drained,
    input logic [NumCells-1:0] fft_sat,

    input subframe_t [NumCells-1:0]               subframe,
    input logic      [NumCells-1:0][RingIdxW-1:0] dring_cons,
    input logic      [NumCells-1:0][RingIdxW-1:0] rring_wr,
    input logic      [NumCells-1:0][   SlotW : 0] slots_used,

    output logic [NumCells-1:0]                enable,
    output logic [NumCells-1:0]                aborting,
    output logic [NumCells-1:0][ AxiAddrW-1:8] dring_base,
    output logic [NumCells-1:0][RingLog2W-1:0] dring_log2,
    output logic [NumCells-1:0][ RingIdxW-1:0] dring_prod,
    output logic [NumCells-1:0][ AxiAddrW-1:0] rring_base,
    output logic [NumCells-1:0][RingLog2W-1:0] rring_log2,
    output logic [NumCells-1:0][ RingIdxW-1:0] rring_rd,
    output logic [NumCells-1:0][  FactorW-1:0] thresh_a,
    output logic [NumCells-1:0][ ThreshBW-1:0] thresh_b,
    output logic [NumCells-1:0][  FactorW-1:0] sidelobe,
    output logic [NumCells-1:0][  FactorW-1:0] pre_thresh,
    output logic [NumCells-1:0][  BudgetW-1:0] budget,
    output logic [NumCells-1:0][   GuardW-1:0] guard,
    output logic [NumCells-1:0][  WeightW-1:0] weight,
    output logic [NumCells-1:0]                irq
);

  localparam logic [ApbDataW-1:0] BlockId = 32'h594B_5001;

  // word offsets inside a cell block
  localparam int unsigned RegCtrl = 0;
  localparam int unsigned RegStatus = 1;
  localparam int unsigned RegIrqStatus = 2;
  localparam int unsigned RegIrqEnable = 3;
  localparam int unsigned RegDringBaseLo = 4;
  localparam int unsigned RegDringBaseHi = 5;
  localparam int unsigned RegDringLog2 = 6;
  localparam int unsigned RegDringProd = 7;
  localparam int unsigned RegDringCons = 8;
  localparam int unsigned RegRringBaseLo = 9;
  localparam int unsigned RegRringBaseHi = 10;
  localparam int unsigned RegRringLog2 = 11;
  localparam int unsigned RegRringWr = 12;
  localparam int unsigned RegRringRd = 13;
  localparam int unsigned RegThreshA = 14;
  localparam int unsigned RegThreshB = 15;
  localparam int unsigned RegSidelobe = 16;
  localparam int unsigned RegPreThresh = 17;
  localparam int unsigned RegBudget = 18;
  localparam int unsigned RegWeight = 19;
  localparam int unsigned RegSubframe = 20;
  localparam int unsigned RegCntFirst = 21;
  localparam int unsigned RegCntLast = 26;
  localparam int unsigned RegGuard = 27;
  localparam int unsigned RegCntFftSat = 28;
  localparam int unsigned RegLast = RegCntFftSat;

  localparam int unsigned RegIndexW = 5;
  localparam int unsigned NumCounters = RegCntLast - RegCntFirst + 2;
  localparam int unsigned CntDropped = 0;
  localparam int unsigned CntOverrun = 1;
  localparam int unsigned CntDescError = 2;
  localparam int unsigned CntRptError = 3;
  localparam int unsigned CntStreamError = 4;
  localparam int unsigned CntExpired = 5;
  localparam int unsigned CntFftSat = 6;

  localparam logic [FactorW-1:0] ThreshAReset = 16'h0A00;
  localparam logic [FactorW-1:0] SidelobeReset = 16'h0A00;
  localparam logic [FactorW-1:0] PreThreshReset = 16'h0200;
  localparam logic [BudgetW-1:0] BudgetReset = 20'd80000;
  localparam logic [WeightW-1:0] WeightReset = 4'd1;
  localparam logic [GuardW-1:0] GuardReset = 2'd2;
  localparam logic [RingLog2W-1:0] Log2Max = RingLog2W'(RingLog2Max);

  typedef enum logic [1:0] {
    AccNone = 2'd0,
    AccId   = 2'd1,
    AccLane = 2'd2,
    AccCell = 2'd3
  } access_e;

  typedef logic [CountW-1:0] count_t;

  // register index of each counter
  function automatic logic [RegIndexW-1:0] counter_reg(input int unsigned k);
    return (k == CntFftSat) ? RegIndexW'(RegCntFftSat) : RegIndexW'(RegCntFirst + k);
  endfunction

  // apb decode
  logic setup;
  logic access_write;
  access_e decode_kind;
  cell_t decode_cell;
  logic [RegIndexW-1:0] decode_index;

  access_e acc_kind_q;
  cell_t acc_cell_q;
  logic [RegIndexW-1:0] acc_index_q;

  logic [ApbDataW-1:0] write_mask;
  logic [ApbDataW-1:0] keep_mask;
  logic [ApbDataW-1:0] set_bits;
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] prdata_q;
  logic pslverr_q;

  // register storage
  logic [NumCells-1:0] enable_q;
  logic [NumCells-1:0] aborting_q;
  logic [NumCells-1:0] read_error_q;
  logic [NumCells-1:0] write_error_q;
  logic [NumCells-1:0][IrqW-1:0] irq_status_q;
  logic [NumCells-1:0][IrqW-1:0] irq_enable_q;
  logic [NumCells-1:0][31:8] dring_base_lo_q;
  logic [NumCells-1:0][7:0] dring_base_hi_q;
  logic [NumCells-1:0][RingLog2W-1:0] dring_log2_q;
  logic [NumCells-1:0][RingIdxW-1:0] dring_prod_q;
  logic [NumCells-1:0][31:5] rring_base_lo_q;
  logic [NumCells-1:0][7:0] rring_base_hi_q;
  logic [NumCells-1:0][RingLog2W-1:0] rring_log2_q;
  logic [NumCells-1:0][RingIdxW-1:0] rring_rd_q;
  logic [NumCells-1:0][FactorW-1:0] thresh_a_q;
  logic [NumCells-1:0][ThreshBW-1:0] thresh_b_q;
  logic [NumCells-1:0][FactorW-1:0] sidelobe_q;
  logic [NumCells-1:0][FactorW-1:0] pre_thresh_q;
  logic [NumCells-1:0][BudgetW-1:0] budget_q;
  logic [NumCells-1:0][WeightW-1:0] weight_q;
  logic [NumCells-1:0][GuardW-1:0] guard_q;
  count_t [NumCells-1:0][NumCounters-1:0] counter_q;
  count_t [NumLanes-1:0] lane_errors_q;

  // the clear comes late from the bus, so it only selects between two finished values
  function automatic count_t count_next(input count_t value, input logic event_pulse,
                                        input logic clear);
    count_t counted;
    counted = (event_pulse && value != '1) ? value + 1'b1 : value;
    return clear ? count_t'(event_pulse) : counted;
  endfunction

  // address decode in the setup phase
  always_comb begin
    decode_kind  = AccNone;
    decode_cell  = '0;
    decode_index = '0;
    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr[11:2] == 10'd0) begin
        decode_kind = AccId;
      end else if (apb_paddr[11:4] == 8'h01) begin
        decode_kind  = AccLane;
        decode_index = RegIndexW'(apb_paddr[3:2]);
      end else if ((apb_paddr[11:8] == 4'h1 || apb_paddr[11:8] == 4'h2)
                   && apb_paddr[7:2] <= 6'(RegLast)) begin
        decode_kind  = AccCell;
        decode_cell  = apb_paddr[9];
        decode_index = apb_paddr[6:2];
      end
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    unique case (decode_kind)
      AccId:   read_data = BlockId;
      AccLane: read_data = ApbDataW'(lane_errors_q[decode_index[1:0]]);
      AccCell: begin
        unique case (decode_index)
          RegIndexW'(RegCtrl): read_data = {30'd0, aborting_q[decode_cell], enable_q[decode_cell]};
          RegIndexW'(RegStatus):
          read_data = {
            25'd0,
            slots_used[decode_cell],
            write_error_q[decode_cell],
            read_error_q[decode_cell],
            aborting_q[decode_cell],
            enable_q[decode_cell]
          };
          RegIndexW'(RegIrqStatus): read_data = ApbDataW'(irq_status_q[decode_cell]);
          RegIndexW'(RegIrqEnable): read_data = ApbDataW'(irq_enable_q[decode_cell]);
          RegIndexW'(RegDringBaseLo): read_data = {dring_base_lo_q[decode_cell], 8'd0};
          RegIndexW'(RegDringBaseHi): read_data = ApbDataW'(dring_base_hi_q[decode_cell]);
          RegIndexW'(RegDringLog2): read_data = ApbDataW'(dring_log2_q[decode_cell]);
          RegIndexW'(RegDringProd): read_data = ApbDataW'(dring_prod_q[decode_cell]);
          RegIndexW'(RegDringCons): read_data = ApbDataW'(dring_cons[decode_cell]);
          RegIndexW'(RegRringBaseLo): read_data = {rring_base_lo_q[decode_cell], 5'd0};
          RegIndexW'(RegRringBaseHi): read_data = ApbDataW'(rring_base_hi_q[decode_cell]);
          RegIndexW'(RegRringLog2): read_data = ApbDataW'(rring_log2_q[decode_cell]);
          RegIndexW'(RegRringWr): read_data = ApbDataW'(rring_wr[decode_cell]);
          RegIndexW'(RegRringRd): read_data = ApbDataW'(rring_rd_q[decode_cell]);
          RegIndexW'(RegThreshA): read_data = ApbDataW'(thresh_a_q[decode_cell]);
          RegIndexW'(RegThreshB): read_data = thresh_b_q[decode_cell];
          RegIndexW'(RegSidelobe): read_data = ApbDataW'(sidelobe_q[decode_cell]);
          RegIndexW'(RegPreThresh): read_data = ApbDataW'(pre_thresh_q[decode_cell]);
          RegIndexW'(RegBudget): read_data = ApbDataW'(budget_q[decode_cell]);
          RegIndexW'(RegWeight): read_data = ApbDataW'(weight_q[decode_cell]);
          RegIndexW'(RegSubframe): read_data = ApbDataW'(subframe[decode_cell]);
          RegIndexW'(RegGuard): read_data = ApbDataW'(guard_q[decode_cell]);
          default: begin
            for (int k = 0; k < NumCounters; k++) begin
              if (decode_index == counter_reg(k)) begin
                read_data = ApbDataW'(counter_q[decode_cell][k]);
              end
            end
          end
        endcase
      end
      default: read_data = '0;
    endcase
  end

  // access phase registers
  assign setup = apb_psel && !apb_penable;
  assign access_write = apb_psel && apb_penable && apb_pwrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_kind_q  <= AccNone;
      acc_cell_q  <= '0;
      acc_index_q <= '0;
      prdata_q    <= '0;
      pslverr_q   <= 1'b0;
    end else begin
      if (setup) begin
        acc_kind_q  <= decode_kind;
        acc_cell_q  <= decode_cell;
        acc_index_q <= decode_index;
      end
      prdata_q  <= (setup && !apb_pwrite) ? read_data : '0;
      pslverr_q <= setup && decode_kind == AccNone;
    end
  end

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{apb_pstrb[b]}};
  end

  assign keep_mask = ~write_mask;
  assign set_bits = apb_pwdata & write_mask;

  assign apb_prdata = prdata_q;
  assign apb_pslverr = pslverr_q;
  assign apb_pready = rst_n;

  // lane error counters
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    logic clear;

    assign clear = access_write && acc_kind_q == AccLane && acc_index_q[1:0] == 2'(l);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_errors_q[l] <= '0;
      end else begin
        lane_errors_q[l] <= count_next(lane_errors_q[l], lane_error[l], clear);
      end
    end
  end

  // cell register blocks
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [RegLast:0] write_hit;
    logic ctrl_write;
    logic abort_start;
    logic enable_set;
    logic [IrqW-1:0] irq_set;
    logic [IrqW-1:0] irq_clear;
    logic [NumCounters-1:0] counter_event;

    for (genvar r = 0; r <= RegLast; r++) begin : g_hit
      assign write_hit[r] = access_write && acc_kind_q == AccCell && acc_cell_q == cell_t'(c)
          && acc_index_q == RegIndexW'(r);
    end

    // control
    assign ctrl_write  = write_hit[RegCtrl] && apb_pstrb[0];
    assign abort_start = ctrl_write && apb_pwdata[1] && !aborting_q[c];
    assign enable_set  = ctrl_write && apb_pwdata[0] && !apb_pwdata[1] && !aborting_q[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q[c]      <= 1'b0;
        aborting_q[c]    <= 1'b0;
        read_error_q[c]  <= 1'b0;
        write_error_q[c] <= 1'b0;
      end else begin
        if (read_error[c] || abort_start) begin
          enable_q[c] <= 1'b0;
        end else if (ctrl_write && !aborting_q[c]) begin
          enable_q[c] <= apb_pwdata[0];
        end

        if (abort_start) begin
          aborting_q[c] <= 1'b1;
        end else if (drained[c]) begin
          aborting_q[c] <= 1'b0;
        end

        if (read_error[c]) begin
          read_error_q[c] <= 1'b1;
        end else if (enable_set) begin
          read_error_q[c] <= 1'b0;
        end

        if (rpt_axi_error[c]) begin
          write_error_q[c] <= 1'b1;
        end else if (enable_set) begin
          write_error_q[c] <= 1'b0;
        end
      end
    end

    // interrupts
    always_comb begin
      irq_set = '0;
      irq_set[IrqRecord] = rpt_written[c];
      irq_set[IrqDescError] = desc_error[c];
      irq_set[IrqDescAxiError] = read_error[c];
      irq_set[IrqRptAxiError] = rpt_axi_error[c];
      irq_set[IrqOverflow] = rpt_dropped[c];
      irq_set[IrqOverrun] = overrun[c];
      irq_set[IrqAbortDone] = aborting_q[c] && drained[c];
      irq_set[IrqStreamError] = stream_error[c];
    end

    assign irq_clear = (write_hit[RegIrqStatus] && apb_pstrb[0]) ? apb_pwdata[IrqW-1:0] : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        irq_status_q[c] <= '0;
        irq_enable_q[c] <= '0;
      end else begin
        irq_status_q[c] <= (irq_status_q[c] & ~irq_clear) | irq_set;
        if (write_hit[RegIrqEnable] && apb_pstrb[0]) begin
          irq_enable_q[c] <= apb_pwdata[IrqW-1:0];
        end
      end
    end

    assign irq[c] = |(irq_status_q[c] & irq_enable_q[c]);

    // rings and occasion defaults
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dring_base_lo_q[c] <= '0;
        dring_base_hi_q[c] <= '0;
        dring_log2_q[c]    <= '0;
        dring_prod_q[c]    <= '0;
        rring_base_lo_q[c] <= '0;
        rring_base_hi_q[c] <= '0;
        rring_log2_q[c]    <= '0;
        rring_rd_q[c]      <= '0;
        thresh_a_q[c]      <= ThreshAReset;
        thresh_b_q[c]      <= '0;
        sidelobe_q[c]      <= SidelobeReset;
        pre_thresh_q[c]    <= PreThreshReset;
        budget_q[c]        <= BudgetReset;
        weight_q[c]        <= WeightReset;
        guard_q[c]         <= GuardReset;
      end else begin
        if (write_hit[RegDringBaseLo]) begin
          dring_base_lo_q[c] <= (dring_base_lo_q[c] & keep_mask[31:8]) | set_bits[31:8];
        end
        if (write_hit[RegDringBaseHi]) begin
          dring_base_hi_q[c] <= (dring_base_hi_q[c] & keep_mask[7:0]) | set_bits[7:0];
        end
        if (write_hit[RegDringLog2]) begin
          dring_log2_q[c] <= (dring_log2_q[c] & keep_mask[RingLog2W-1:0]) | set_bits[RingLog2W-1:0];
        end
        if (write_hit[RegDringProd]) begin
          dring_prod_q[c] <= (dring_prod_q[c] & keep_mask[RingIdxW-1:0]) | set_bits[RingIdxW-1:0];
        end
        if (write_hit[RegRringBaseLo]) begin
          rring_base_lo_q[c] <= (rring_base_lo_q[c] & keep_mask[31:5]) | set_bits[31:5];
        end
        if (write_hit[RegRringBaseHi]) begin
          rring_base_hi_q[c] <= (rring_base_hi_q[c] & keep_mask[7:0]) | set_bits[7:0];
        end
        if (write_hit[RegRringLog2]) begin
          rring_log2_q[c] <= (rring_log2_q[c] & keep_mask[RingLog2W-1:0]) | set_bits[RingLog2W-1:0];
        end
        if (write_hit[RegRringRd]) begin
          rring_rd_q[c] <= (rring_rd_q[c] & keep_mask[RingIdxW-1:0]) | set_bits[RingIdxW-1:0];
        end
        if (write_hit[RegThreshA]) begin
          thresh_a_q[c] <= (thresh_a_q[c] & keep_mask[FactorW-1:0]) | set_bits[FactorW-1:0];
        end
        if (write_hit[RegThreshB]) begin
          thresh_b_q[c] <= (thresh_b_q[c] & keep_mask[ThreshBW-1:0]) | set_bits[ThreshBW-1:0];
        end
        if (write_hit[RegSidelobe]) begin
          sidelobe_q[c] <= (sidelobe_q[c] & keep_mask[FactorW-1:0]) | set_bits[FactorW-1:0];
        end
        if (write_hit[RegPreThresh]) begin
          pre_thresh_q[c] <= (pre_thresh_q[c] & keep_mask[FactorW-1:0]) | set_bits[FactorW-1:0];
        end
        if (write_hit[RegBudget]) begin
          budget_q[c] <= (budget_q[c] & keep_mask[BudgetW-1:0]) | set_bits[BudgetW-1:0];
        end
        if (write_hit[RegWeight]) begin
          weight_q[c] <= (weight_q[c] & keep_mask[WeightW-1:0]) | set_bits[WeightW-1:0];
        end
        if (write_hit[RegGuard]) begin
          guard_q[c] <= (guard_q[c] & keep_mask[GuardW-1:0]) | set_bits[GuardW-1:0];
        end
      end
    end

    // event counters
    assign counter_event[CntDropped] = rpt_dropped[c];
    assign counter_event[CntOverrun] = overrun[c];
    assign counter_event[CntDescError] = desc_error[c];
    assign counter_event[CntRptError] = rpt_axi_error[c];
    assign counter_event[CntStreamError] = stream_error[c];
    assign counter_event[CntExpired] = expired[c];
    assign counter_event[CntFftSat] = fft_sat[c];

    for (genvar k = 0; k < NumCounters; k++) begin : g_counter
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          counter_q[c][k] <= '0;
        end else begin
          counter_q[c][k] <=
              count_next(counter_q[c][k], counter_event[k], write_hit[counter_reg(k)]);
        end
      end
    end

    // unit outputs
    assign enable[c] = enable_q[c];
    assign aborting[c] = aborting_q[c];
    assign dring_base[c] = {dring_base_hi_q[c], dring_base_lo_q[c]};
    assign dring_log2[c] = (dring_log2_q[c] > Log2Max) ? Log2Max : dring_log2_q[c];
    assign dring_prod[c] = dring_prod_q[c];
    assign rring_base[c] = {rring_base_hi_q[c], rring_base_lo_q[c], 5'd0};
    assign rring_log2[c] = (rring_log2_q[c] > Log2Max) ? Log2Max : rring_log2_q[c];
    assign rring_rd[c] = rring_rd_q[c];
    assign thresh_a[c] = thresh_a_q[c];
    assign thresh_b[c] = thresh_b_q[c];
    assign sidelobe[c] = sidelobe_q[c];
    assign pre_thresh[c] = pre_thresh_q[c];
    assign budget[c] = budget_q[c];
    assign guard[c] = guard_q[c];
    assign weight[c] = (weight_q[c] == '0) ? WeightW'(1) : weight_q[c];
  end

endmodule
