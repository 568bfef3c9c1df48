module ykp_smem_halves
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  fe_take,
    input cell_t fe_take_cell,
    input half_t fe_take_half,
    input logic  fe_done,
    input cell_t fe_done_cell,
    input half_t fe_done_half,
    input logic  fe_free,
    input cell_t fe_free_cell,
    input half_t fe_free_half,
    input logic  fft_done,
    input cell_t fft_done_cell,
    input half_t fft_done_half,
    input logic  sched_free,
    input cell_t sched_free_cell,
    input half_t sched_free_half,

    input logic  [NumCells-1:0][NumBanks-1:0]                cap_we,
    input half_t [NumCells-1:0]                              cap_half,
    input logic  [NumCells-1:0][NumBanks-1:0][BankAddrW-1:0] cap_addr,
    input logic  [NumCells-1:0][NumBanks-1:0][    WordW-1:0] cap_data,

    input logic  [NumBanks-1:0]                fft_en,
    input logic  [NumBanks-1:0]                fft_we,
    input cell_t [NumBanks-1:0]                fft_cell,
    input half_t [NumBanks-1:0]                fft_half,
    input logic  [NumBanks-1:0]                fft_bank,
    input logic  [NumBanks-1:0][BankAddrW-1:0] fft_addr,
    input logic  [NumBanks-1:0][    WordW-1:0] fft_wdata,

    input logic                  corr_en,
    input logic                  corr_we,
    input cell_t                 corr_cell,
    input half_t                 corr_half,
    input logic                  corr_bank,
    input logic  [BankAddrW-1:0] corr_addr,
    input logic  [    WordW-1:0] corr_wdata
);

  ykp_half_if half ();
  ykp_cap_wr_if cap_wr ();
  ykp_smem_port_if fft_port0 ();
  ykp_smem_port_if fft_port1 ();
  ykp_smem_port_if corr_port ();

  // requesters and ports are free
  always_comb begin
    half.fe_take = fe_take;
    half.fe_take_cell = fe_take_cell;
    half.fe_take_half = fe_take_half;
    half.fe_done = fe_done;
    half.fe_done_cell = fe_done_cell;
    half.fe_done_half = fe_done_half;
    half.fe_free = fe_free;
    half.fe_free_cell = fe_free_cell;
    half.fe_free_half = fe_free_half;
    half.fft_done = fft_done;
    half.fft_done_cell = fft_done_cell;
    half.fft_done_half = fft_done_half;
    half.sched_free = sched_free;
    half.sched_free_cell = sched_free_cell;
    half.sched_free_half = sched_free_half;

    cap_wr.we = cap_we;
    cap_wr.half = cap_half;
    cap_wr.addr = cap_addr;
    cap_wr.data = cap_data;

    fft_port0.en = fft_en[0];
    fft_port0.we = fft_we[0];
    fft_port0.cell_id = fft_cell[0];
    fft_port0.half = fft_half[0];
    fft_port0.bank = fft_bank[0];
    fft_port0.addr = fft_addr[0];
    fft_port0.wdata = fft_wdata[0];
    fft_port1.en = fft_en[1];
    fft_port1.we = fft_we[1];
    fft_port1.cell_id = fft_cell[1];
    fft_port1.half = fft_half[1];
    fft_port1.bank = fft_bank[1];
    fft_port1.addr = fft_addr[1];
    fft_port1.wdata = fft_wdata[1];

    corr_port.en = corr_en;
    corr_port.we = corr_we;
    corr_port.cell_id = corr_cell;
    corr_port.half = corr_half;
    corr_port.bank = corr_bank;
    corr_port.addr = corr_addr;
    corr_port.wdata = corr_wdata;
  end

  ykp_smem u_smem (
      .clk      (clk),
      .rst_n    (rst_n),
      .half     (half.smem),
      .cap_wr   (cap_wr.smem),
      .fft_port0(fft_port0.slave),
      .fft_port1(fft_port1.slave),
      .corr_port(corr_port.slave)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // the front end makes at most one of its requests in a cycle
  always_comb begin
    assume (32'(fe_take) + 32'(fe_done) + 32'(fe_free) <= 1);
  end

  // state of every half by the request table, kept apart from the design
  half_state_e [NumCells-1:0][NumHalves-1:0] expected_q;
  logic [NumBanks-1:0][SmemRdLat-1:0] fft_read_q;
  cell_t [NumBanks-1:0][SmemRdLat-1:0] fft_read_cell_q;
  half_t [NumBanks-1:0][SmemRdLat-1:0] fft_read_half_q;
  logic [SmemRdLat-1:0] corr_read_q;
  cell_t [SmemRdLat-1:0] corr_read_cell_q;
  half_t [SmemRdLat-1:0] corr_read_half_q;
  logic [SmemRdLat-1:0] corr_read_bank_q;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      logic take;
      logic done;
      logic drop;
      logic spectra;
      logic release_half;
      half_state_e state;
      half_state_e next;

      assign take = fe_take && fe_take_cell == cell_t'(c) && fe_take_half == half_t'(h);
      assign done = fe_done && fe_done_cell == cell_t'(c) && fe_done_half == half_t'(h);
      assign drop = fe_free && fe_free_cell == cell_t'(c) && fe_free_half == half_t'(h);
      assign spectra = fft_done && fft_done_cell == cell_t'(c) && fft_done_half == half_t'(h);
      assign release_half = sched_free && sched_free_cell == cell_t'(c)
          && sched_free_half == half_t'(h);
      assign state = half.state[c][h];

      always_comb begin
        next = expected_q[c][h];
        if (expected_q[c][h] == HalfFree && take) next = HalfCapture;
        if (expected_q[c][h] == HalfCapture && done) next = HalfTransform;
        if (expected_q[c][h] == HalfCapture && drop) next = HalfFree;
        if (expected_q[c][h] == HalfTransform && spectra) next = HalfCorrelate;
        if (expected_q[c][h] == HalfCorrelate && release_half) next = HalfFree;
        if (expected_q[c][h] == HalfCorrelate && take) next = HalfCapture;
      end

      always_ff @(posedge clk) begin
        if (!rst_n) expected_q[c][h] <= HalfFree;
        else expected_q[c][h] <= next;
      end

      // the macros of a half see only the accesses of its owner
      for (genvar b = 0; b < NumBanks; b++) begin : g_bank
        logic fe_access;
        logic fft_access;
        logic corr_access;
        logic macro_en;
        logic macro_we;
        logic [BankAddrW-1:0] macro_addr;
        logic [WordW-1:0] macro_wdata;

        assign fe_access = state == HalfCapture && cap_half[c] == half_t'(h) && cap_we[c][b];
        assign fft_access = state == HalfTransform && fft_en[b] && fft_cell[b] == cell_t'(c)
            && fft_half[b] == half_t'(h);
        assign corr_access = state == HalfCorrelate && corr_en && corr_cell == cell_t'(c)
            && corr_half == half_t'(h) && corr_bank == b[0];
        assign macro_en = u_smem.g_cell[c].g_half[h].g_bank[b].en;
        assign macro_we = u_smem.g_cell[c].g_half[h].g_bank[b].we;
        assign macro_addr = u_smem.g_cell[c].g_half[h].g_bank[b].addr;
        assign macro_wdata = u_smem.g_cell[c].g_half[h].g_bank[b].wdata;

        always_ff @(posedge clk) begin
          if (started_q && rst_n) begin
            ap_macro_owner : assert (macro_en == (fe_access || fft_access || corr_access));
            ap_macro_write :
            assert (!macro_en || macro_we == (fe_access || fft_access && fft_we[b]));
            ap_macro_fe :
            assert (!fe_access || macro_addr == cap_addr[c][b] && macro_wdata == cap_data[c][b]);
            ap_macro_fft :
            assert (!fft_access || macro_addr == fft_addr[b]
                && (!fft_we[b] || macro_wdata == fft_wdata[b]));
            ap_macro_corr : assert (!corr_access || macro_addr == corr_addr);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (started_q) begin
          ap_state : assert (state == expected_q[c][h]);
        end
      end
    end
  end

  // reads performed, by the state of the half in the cycle of the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_read_q  <= '0;
      corr_read_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        fft_read_q[b] <= {
          fft_read_q[b][0],
          fft_en[b] && !fft_we[b] && expected_q[fft_cell[b]][fft_half[b]] == HalfTransform
        };
      end
      corr_read_q <= {corr_read_q[0], corr_en && expected_q[corr_cell][corr_half] == HalfCorrelate};
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      fft_read_cell_q[b] <= {fft_read_cell_q[b][0], fft_cell[b]};
      fft_read_half_q[b] <= {fft_read_half_q[b][0], fft_half[b]};
    end
    corr_read_cell_q <= {corr_read_cell_q[0], corr_cell};
    corr_read_half_q <= {corr_read_half_q[0], corr_half};
    corr_read_bank_q <= {corr_read_bank_q[0], corr_bank};
  end

  logic [WordW-1:0] fft_expected0;
  logic [WordW-1:0] fft_expected1;
  logic [WordW-1:0] corr_expected;

  assign fft_expected0 = fft_read_q[0][1]
      ? u_smem.rdata[fft_read_cell_q[0][1]][fft_read_half_q[0][1]][0] : '0;
  assign fft_expected1 = fft_read_q[1][1]
      ? u_smem.rdata[fft_read_cell_q[1][1]][fft_read_half_q[1][1]][1] : '0;
  assign corr_expected = corr_read_q[1]
      ? u_smem.rdata[corr_read_cell_q[1]][corr_read_half_q[1]][corr_read_bank_q[1]] : '0;

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      ap_fft_rdata0 : assert (fft_port0.rdata == fft_expected0);
      ap_fft_rdata1 : assert (fft_port1.rdata == fft_expected1);
      ap_corr_rdata : assert (corr_port.rdata == corr_expected);
    end
  end

  // reachability of the cases that meet on one half
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_reclaim : cover (fe_take && half.state[fe_take_cell][fe_take_half] == HalfCorrelate);
      cp_take_and_free :
      cover (fe_take && sched_free && fe_take_cell == sched_free_cell
          && fe_take_half == sched_free_half && half.state[fe_take_cell][fe_take_half] == HalfCorrelate);
      cp_round_trip :
      cover (sched_free && half.state[sched_free_cell][sched_free_half] == HalfCorrelate
          && sched_free_cell == cell_t'(1));
      cp_fft_read : cover (fft_port1.rdata != '0);
    end
  end

endmodule
