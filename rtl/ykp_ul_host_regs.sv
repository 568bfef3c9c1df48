module ykp_ul_host_regs
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    ykp_ul_evt_if.host evt,

    input logic [NumCells-1:0] fetch_error,
    input logic [NumCells-1:0] abort_done,
    input logic [NumCells-1:0][RingIdxW-1:0] dring_cons,
    input logic [NumCells-1:0][1:0] held,
    input logic [NumCells-1:0][RingIdxW-1:0] rring_wr,

    output logic  [NumCells-1:0]                  enable,
    output logic  [NumCells-1:0]                  abort,
    output addr_t [NumCells-1:0]                  dring_base,
    output logic  [NumCells-1:0][  RingLog2W-1:0] dring_log2,
    output logic  [NumCells-1:0][   RingIdxW-1:0] dring_prod,
    output addr_t [NumCells-1:0]                  rring_base,
    output logic  [NumCells-1:0][  RingLog2W-1:0] rring_log2,
    output logic  [NumCells-1:0][   RingIdxW-1:0] rring_rd,
    output logic  [NumCells-1:0][    BudgetW-1:0] budget,
    output logic  [NumCells-1:0][CellWeightW-1:0] weight,
    output logic  [NumCells-1:0][     NoiseW-1:0] noise_floor,
    output logic  [NumCells-1:0]                  irq
);

  localparam logic [ApbDataW-1:0] BlockId = 32'h594B_5501;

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
  localparam int unsigned RegBudget = 14;
  localparam int unsigned RegWeight = 15;
  localparam int unsigned RegNoiseFloor = 16;
  localparam int unsigned RegCntFirst = 17;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned RegLast = RegCntFirst + NumCounters - 1;
  localparam int unsigned RegIndexW = 5;

  // counter order, matching the register order
  localparam int unsigned CntItems = 0;
  localparam int unsigned CntDropped = 1;
  localparam int unsigned CntDescError = 2;
  localparam int unsigned CntAllocError = 3;
  localparam int unsigned CntRdError = 4;
  localparam int unsigned CntWrError = 5;
  localparam int unsigned CntRptError = 6;
  localparam int unsigned CntExpired = 7;

  localparam logic [BudgetW-1:0] BudgetReset = BudgetW'(80000);
  localparam logic [CellWeightW-1:0] WeightReset = CellWeightW'(1);
  localparam logic [NoiseW-1:0] NoiseFloorReset = NoiseW'(32'h100);
  localparam logic [RingLog2W-1:0] Log2Max = RingLog2W'(RingLog2Max);

  typedef enum logic [1:0] {
    AccNone = 2'd0,
    AccId   = 2'd1,
    AccCell = 2'd2
  } access_e;

  typedef logic [CountW-1:0] count_t;

  function automatic count_t count_next(input count_t value, input logic pulse, input logic clear);
    count_t counted;
    counted = (pulse && value != '1) ? value + 1'b1 : value;
    return clear ? count_t'(pulse) : counted;
  endfunction

  logic setup;
  logic access_write;
  access_e decode_kind;
  cell_t decode_cell;
  logic [RegIndexW-1:0] decode_index;
  access_e acc_kind_q;
  cell_t acc_cell_q;
  logic [RegIndexW-1:0] acc_index_q;
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] prdata_q;
  logic pslverr_q;
  logic [ApbDataW-1:0] byte_mask;

  logic [NumCells-1:0] enable_q;
  logic [NumCells-1:0] abort_q;
  logic [NumCells-1:0] fetch_error_q;
  logic [NumCells-1:0] report_error_q;
  logic [NumCells-1:0][IrqW-1:0] irq_status_q;
  logic [NumCells-1:0][IrqW-1:0] irq_enable_q;
  logic [NumCells-1:0][31:4] dring_base_lo_q;
  logic [NumCells-1:0][7:0] dring_base_hi_q;
  logic [NumCells-1:0][RingLog2W-1:0] dring_log2_q;
  logic [NumCells-1:0][RingIdxW-1:0] dring_prod_q;
  logic [NumCells-1:0][31:6] rring_base_lo_q;
  logic [NumCells-1:0][7:0] rring_base_hi_q;
  logic [NumCells-1:0][RingLog2W-1:0] rring_log2_q;
  logic [NumCells-1:0][RingIdxW-1:0] rring_rd_q;
  logic [NumCells-1:0][BudgetW-1:0] budget_q;
  logic [NumCells-1:0][CellWeightW-1:0] weight_q;
  logic [NumCells-1:0][NoiseW-1:0] noise_floor_q;
  count_t [NumCells-1:0][NumCounters-1:0] counter_q;

  // setup phase decode
  always_comb begin
    decode_kind  = AccNone;
    decode_cell  = '0;
    decode_index = '0;
    if (paddr[1:0] == 2'b00) begin
      if (paddr[11:2] == 10'd0) begin
        decode_kind = AccId;
      end else if ((paddr[11:8] == 4'h1 || paddr[11:8] == 4'h2) && paddr[7]
                   == 1'b0 && paddr[6:2] <= RegIndexW'(RegLast)) begin
        decode_kind  = AccCell;
        decode_cell  = cell_t'(paddr[9]);
        decode_index = paddr[6:2];
      end
    end
  end

  // read mux, with every register word formed from flops first so that only the address bits
  // steer the final selection
  logic [NumCells-1:0][31:0][ApbDataW-1:0] cell_words;

  for (genvar c = 0; c < NumCells; c++) begin : g_words
    always_comb begin
      cell_words[c] = '0;
      cell_words[c][RegCtrl] = ApbDataW'({abort_q[c], enable_q[c]});
      cell_words[c][RegStatus] = ApbDataW'({
        held[c], report_error_q[c], fetch_error_q[c], abort_q[c], enable_q[c]
      });
      cell_words[c][RegIrqStatus] = ApbDataW'(irq_status_q[c]);
      cell_words[c][RegIrqEnable] = ApbDataW'(irq_enable_q[c]);
      cell_words[c][RegDringBaseLo] = {dring_base_lo_q[c], 4'd0};
      cell_words[c][RegDringBaseHi] = ApbDataW'(dring_base_hi_q[c]);
      cell_words[c][RegDringLog2] = ApbDataW'(dring_log2_q[c]);
      cell_words[c][RegDringProd] = ApbDataW'(dring_prod_q[c]);
      cell_words[c][RegDringCons] = ApbDataW'(dring_cons[c]);
      cell_words[c][RegRringBaseLo] = {rring_base_lo_q[c], 6'd0};
      cell_words[c][RegRringBaseHi] = ApbDataW'(rring_base_hi_q[c]);
      cell_words[c][RegRringLog2] = ApbDataW'(rring_log2_q[c]);
      cell_words[c][RegRringWr] = ApbDataW'(rring_wr[c]);
      cell_words[c][RegRringRd] = ApbDataW'(rring_rd_q[c]);
      cell_words[c][RegBudget] = ApbDataW'(budget_q[c]);
      cell_words[c][RegWeight] = ApbDataW'(weight_q[c]);
      cell_words[c][RegNoiseFloor] = noise_floor_q[c];
      for (int k = 0; k < NumCounters; k++) begin
        cell_words[c][RegCntFirst+k] = ApbDataW'(counter_q[c][k]);
      end
    end
  end

  always_comb begin
    unique case (decode_kind)
      AccId:   read_data = BlockId;
      AccCell: read_data = cell_words[decode_cell][decode_index];
      default: read_data = '0;
    endcase
  end

  // access phase
  assign setup = psel && !penable;
  assign access_write = psel && penable && pwrite;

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
      prdata_q  <= (setup && !pwrite) ? read_data : '0;
      pslverr_q <= setup && decode_kind == AccNone;
    end
  end

  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;
  assign pready  = rst_n;

  for (genvar b = 0; b < ApbDataW / 8; b++) begin : g_mask
    assign byte_mask[8*b+:8] = {8{pstrb[b]}};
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

    // control and sticky status
    assign ctrl_write  = write_hit[RegCtrl] && pstrb[0] && !abort_q[c];
    assign abort_start = ctrl_write && pwdata[1];
    assign enable_set  = ctrl_write && pwdata[0] && !pwdata[1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable_q[c]       <= 1'b0;
        abort_q[c]        <= 1'b0;
        fetch_error_q[c]  <= 1'b0;
        report_error_q[c] <= 1'b0;
      end else begin
        if (fetch_error[c] || abort_start) begin
          enable_q[c] <= 1'b0;
        end else if (ctrl_write) begin
          enable_q[c] <= pwdata[0];
        end

        if (abort_start) begin
          abort_q[c] <= 1'b1;
        end else if (abort_done[c]) begin
          abort_q[c] <= 1'b0;
        end

        if (fetch_error[c]) begin
          fetch_error_q[c] <= 1'b1;
        end else if (enable_set) begin
          fetch_error_q[c] <= 1'b0;
        end

        if (evt.report_error[c]) begin
          report_error_q[c] <= 1'b1;
        end else if (enable_set) begin
          report_error_q[c] <= 1'b0;
        end
      end
    end

    // interrupts
    always_comb begin
      irq_set = '0;
      irq_set[IrqSummary] = evt.summary_written[c];
      irq_set[IrqError] = evt.desc_error[c] || evt.alloc_error[c] || evt.read_error[c]
          || evt.write_error[c] || evt.expired[c];
      irq_set[IrqFetchError] = fetch_error[c];
      irq_set[IrqReportError] = evt.report_error[c];
      irq_set[IrqOverflow] = evt.dropped[c];
      irq_set[IrqAbortDone] = abort_done[c];
    end

    assign irq_clear = (write_hit[RegIrqStatus] && pstrb[0]) ? pwdata[IrqW-1:0] : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        irq_status_q[c] <= '0;
        irq_enable_q[c] <= '0;
      end else begin
        irq_status_q[c] <= (irq_status_q[c] & ~irq_clear) | irq_set;
        if (write_hit[RegIrqEnable] && pstrb[0]) begin
          irq_enable_q[c] <= pwdata[IrqW-1:0];
        end
      end
    end

    assign irq[c] = |(irq_status_q[c] & irq_enable_q[c]);

    // rings and configuration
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
        budget_q[c]        <= BudgetReset;
        weight_q[c]        <= WeightReset;
        noise_floor_q[c]   <= NoiseFloorReset;
      end else begin
        if (write_hit[RegDringBaseLo]) begin
          dring_base_lo_q[c] <= (dring_base_lo_q[c] & ~byte_mask[31:4]) | (pwdata[31:4] & byte_mask[31:4]);
        end
        if (write_hit[RegDringBaseHi]) begin
          dring_base_hi_q[c] <= (dring_base_hi_q[c] & ~byte_mask[7:0]) | (pwdata[7:0] & byte_mask[7:0]);
        end
        if (write_hit[RegDringLog2] && pstrb[0]) begin
          dring_log2_q[c] <= pwdata[RingLog2W-1:0];
        end
        if (write_hit[RegDringProd]) begin
          dring_prod_q[c] <= (dring_prod_q[c] & ~byte_mask[15:0]) | (pwdata[15:0] & byte_mask[15:0]);
        end
        if (write_hit[RegRringBaseLo]) begin
          rring_base_lo_q[c] <= (rring_base_lo_q[c] & ~byte_mask[31:6]) | (pwdata[31:6] & byte_mask[31:6]);
        end
        if (write_hit[RegRringBaseHi]) begin
          rring_base_hi_q[c] <= (rring_base_hi_q[c] & ~byte_mask[7:0]) | (pwdata[7:0] & byte_mask[7:0]);
        end
        if (write_hit[RegRringLog2] && pstrb[0]) begin
          rring_log2_q[c] <= pwdata[RingLog2W-1:0];
        end
        if (write_hit[RegRringRd]) begin
          rring_rd_q[c] <= (rring_rd_q[c] & ~byte_mask[15:0]) | (pwdata[15:0] & byte_mask[15:0]);
        end
        if (write_hit[RegBudget]) begin
          budget_q[c] <= (budget_q[c] & ~byte_mask[BudgetW-1:0]) | (pwdata[BudgetW-1:0] & byte_mask[BudgetW-1:0]);
        end
        if (write_hit[RegWeight] && pstrb[0]) begin
          weight_q[c] <= pwdata[CellWeightW-1:0];
        end
        if (write_hit[RegNoiseFloor]) begin
          noise_floor_q[c] <= (noise_floor_q[c] & ~byte_mask) | (pwdata & byte_mask);
        end
      end
    end

    // event counters
    assign counter_event[CntItems] = evt.item_done[c];
    assign counter_event[CntDropped] = evt.dropped[c];
    assign counter_event[CntDescError] = evt.desc_error[c];
    assign counter_event[CntAllocError] = evt.alloc_error[c];
    assign counter_event[CntRdError] = evt.read_error[c];
    assign counter_event[CntWrError] = evt.write_error[c];
    assign counter_event[CntRptError] = evt.report_error[c];
    assign counter_event[CntExpired] = evt.expired[c];

    for (genvar k = 0; k < NumCounters; k++) begin : g_counter
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          counter_q[c][k] <= '0;
        end else begin
          counter_q[c][k] <=
              count_next(counter_q[c][k], counter_event[k], write_hit[RegCntFirst+k]);
        end
      end
    end

    // unit outputs
    assign enable[c] = enable_q[c];
    assign abort[c] = abort_q[c];
    assign dring_base[c] = {dring_base_hi_q[c], dring_base_lo_q[c], 4'd0};
    assign dring_log2[c] = (dring_log2_q[c] > Log2Max) ? Log2Max : dring_log2_q[c];
    assign dring_prod[c] = dring_prod_q[c];
    assign rring_base[c] = {rring_base_hi_q[c], rring_base_lo_q[c], 6'd0};
    assign rring_log2[c] = (rring_log2_q[c] > Log2Max) ? Log2Max : rring_log2_q[c];
    assign rring_rd[c] = rring_rd_q[c];
    assign budget[c] = budget_q[c];
    assign weight[c] = (weight_q[c] == '0) ? CellWeightW'(1) : weight_q[c];
    assign noise_floor[c] = noise_floor_q[c];
  end

endmodule
