module ykp_smem
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_half_if.smem half,
    ykp_cap_wr_if.smem cap_wr,
    ykp_smem_port_if.slave fft_port0,
    ykp_smem_port_if.slave fft_port1,
    ykp_smem_port_if.slave corr_port
);

  localparam int unsigned Depth = 1 << BankAddrW;

  typedef logic [NumBanks-1:0][WordW-1:0] bank_data_t;

  half_state_e [NumCells-1:0][NumHalves-1:0] state_q;

  logic [NumBanks-1:0] fft_en;
  logic [NumBanks-1:0] fft_we;
  cell_t [NumBanks-1:0] fft_cell;
  half_t [NumBanks-1:0] fft_half;
  logic [NumBanks-1:0][BankAddrW-1:0] fft_addr;
  logic [NumBanks-1:0][WordW-1:0] fft_wdata;

  bank_data_t [NumCells-1:0][NumHalves-1:0] rdata;

  logic [NumBanks-1:0][SmemRdLat-1:0] fft_hit_q;
  cell_t [NumBanks-1:0][SmemRdLat-1:0] fft_cell_q;
  half_t [NumBanks-1:0][SmemRdLat-1:0] fft_half_q;
  logic [SmemRdLat-1:0] corr_hit_q;
  cell_t [SmemRdLat-1:0] corr_cell_q;
  half_t [SmemRdLat-1:0] corr_half_q;
  logic [SmemRdLat-1:0] corr_bank_q;
  logic [NumBanks-1:0] fft_hit;
  logic corr_hit;

  // half ownership
  for (genvar c = 0; c < NumCells; c++) begin : g_state_cell
    for (genvar h = 0; h < NumHalves; h++) begin : g_state_half
      logic take;
      logic done;
      logic drop;
      logic spectra;
      logic release_half;

      assign take = half.fe_take && half.fe_take_cell == c[CellW-1:0]
          && half.fe_take_half == h[HalfW-1:0];
      assign done = half.fe_done && half.fe_done_cell == c[CellW-1:0]
          && half.fe_done_half == h[HalfW-1:0];
      assign drop = half.fe_free && half.fe_free_cell == c[CellW-1:0]
          && half.fe_free_half == h[HalfW-1:0];
      assign spectra = half.fft_done && half.fft_done_cell == c[CellW-1:0]
          && half.fft_done_half == h[HalfW-1:0];
      assign release_half = half.sched_free && half.sched_free_cell == c[CellW-1:0]
          && half.sched_free_half == h[HalfW-1:0];

      // a take and a release of one correlated half in one cycle leave it
      // in capture; requests that do not fit the state are ignored
      always_ff @(posedge clk) begin
        if (!rst_n) state_q[c][h] <= HalfFree;
        else begin
          unique case (state_q[c][h])
            HalfFree: if (take) state_q[c][h] <= HalfCapture;
            HalfCapture: begin
              if (done) state_q[c][h] <= HalfTransform;
              else if (drop) state_q[c][h] <= HalfFree;
            end
            HalfTransform: if (spectra) state_q[c][h] <= HalfCorrelate;
            HalfCorrelate: begin
              if (take) state_q[c][h] <= HalfCapture;
              else if (release_half) state_q[c][h] <= HalfFree;
            end
            default: state_q[c][h] <= HalfFree;
          endcase
        end
      end
    end
  end

  assign half.state = state_q;

  // forward FFT ports, one per bank
  assign fft_en = {fft_port1.en, fft_port0.en};
  assign fft_we = {fft_port1.we, fft_port0.we};
  assign fft_cell = {fft_port1.cell_id, fft_port0.cell_id};
  assign fft_half = {fft_port1.half, fft_port0.half};
  assign fft_addr = {fft_port1.addr, fft_port0.addr};
  assign fft_wdata = {fft_port1.wdata, fft_port0.wdata};

  // macros, each driven by the owner of its half
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      for (genvar b = 0; b < NumBanks; b++) begin : g_bank
        logic sel_fe;
        logic sel_fft;
        logic sel_corr;
        logic en;
        logic we;
        logic [BankAddrW-1:0] addr;
        logic [WordW-1:0] wdata;

        assign sel_fe = state_q[c][h] == HalfCapture && cap_wr.half[c] == h[HalfW-1:0]
            && cap_wr.we[c][b];
        assign sel_fft = state_q[c][h] == HalfTransform && fft_en[b] && fft_cell[b] == c[CellW-1:0]
            && fft_half[b] == h[HalfW-1:0];
        assign sel_corr = state_q[c][h] == HalfCorrelate && corr_port.en
            && corr_port.cell_id == c[CellW-1:0] && corr_port.half == h[HalfW-1:0]
            && corr_port.bank == b[0];

        assign en = sel_fe || sel_fft || sel_corr;
        assign we = sel_fe || (sel_fft && fft_we[b]);

        always_comb begin
          if (sel_fe) begin
            addr  = cap_wr.addr[c][b];
            wdata = cap_wr.data[c][b];
          end else if (sel_fft) begin
            addr  = fft_addr[b];
            wdata = fft_wdata[b];
          end else begin
            addr  = corr_port.addr;
            wdata = fft_wdata[b];
          end
        end

        ykp_ram_1p #(
            .Depth(Depth),
            .Width(WordW)
        ) u_ram (
            .clk(clk),
            .en(en),
            .we(we),
            .addr(addr),
            .wdata(wdata),
            .rdata(rdata[c][h][b])
        );
      end
    end
  end

  // read return, selected by the request two cycles back
  for (genvar b = 0; b < NumBanks; b++) begin : g_fft_hit
    assign fft_hit[b] = fft_en[b] && !fft_we[b]
        && state_q[fft_cell[b]][fft_half[b]] == HalfTransform;
  end
  assign corr_hit = corr_port.en && state_q[corr_port.cell_id][corr_port.half] == HalfCorrelate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_hit_q  <= '0;
      corr_hit_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) fft_hit_q[b] <= {fft_hit_q[b][0], fft_hit[b]};
      corr_hit_q <= {corr_hit_q[0], corr_hit};
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      fft_cell_q[b] <= {fft_cell_q[b][0], fft_cell[b]};
      fft_half_q[b] <= {fft_half_q[b][0], fft_half[b]};
    end
    corr_cell_q <= {corr_cell_q[0], corr_port.cell_id};
    corr_half_q <= {corr_half_q[0], corr_port.half};
    corr_bank_q <= {corr_bank_q[0], corr_port.bank};
  end

  assign fft_port0.rdata = fft_hit_q[0][1] ? rdata[fft_cell_q[0][1]][fft_half_q[0][1]][0] : '0;
  assign fft_port1.rdata = fft_hit_q[1][1] ? rdata[fft_cell_q[1][1]][fft_half_q[1][1]][1] : '0;
  assign corr_port.rdata = corr_hit_q[1]
      ? rdata[corr_cell_q[1]][corr_half_q[1]][corr_bank_q[1]] : '0;

  logic unused_corr;
  assign unused_corr = ^{corr_port.we, corr_port.wdata};

endmodule
