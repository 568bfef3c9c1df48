module ykp_smem_chk
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input half_state_e [NumCells-1:0][NumHalves-1:0] state,
    input logic fe_take,
    input cell_t fe_take_cell,
    input half_t fe_take_half,
    input logic fe_done,
    input cell_t fe_done_cell,
    input half_t fe_done_half,
    input logic fe_free,
    input cell_t fe_free_cell,
    input half_t fe_free_half,
    input logic fft_done,
    input cell_t fft_done_cell,
    input half_t fft_done_half,
    input logic sched_free,
    input cell_t sched_free_cell,
    input half_t sched_free_half,
    input logic [NumBanks-1:0] fft_en,
    input logic [NumBanks-1:0] fft_we,
    input cell_t [NumBanks-1:0] fft_cell,
    input half_t [NumBanks-1:0] fft_half,
    input logic [NumBanks-1:0][WordW-1:0] fft_rdata,
    input logic corr_en,
    input logic corr_we,
    input cell_t corr_cell,
    input half_t corr_half,
    input logic corr_bank,
    input logic [WordW-1:0] corr_rdata,
    input logic [NumCells-1:0][NumBanks-1:0] cap_we,
    input half_t [NumCells-1:0] cap_half,
    input logic [NumCells-1:0][NumHalves-1:0][NumBanks-1:0] macro_en,
    input logic [NumCells-1:0][NumHalves-1:0][NumBanks-1:0] macro_we
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // requests fit the state of their half
  a_take_state :
  assert property (fe_take |-> state[fe_take_cell][fe_take_half] inside {HalfFree, HalfCorrelate});
  a_done_state :
  assert property (fe_done |-> state[fe_done_cell][fe_done_half] == HalfCapture);
  a_free_state :
  assert property (fe_free |-> state[fe_free_cell][fe_free_half] == HalfCapture);
  a_fft_state :
  assert property (fft_done |-> state[fft_done_cell][fft_done_half] == HalfTransform);
  a_sched_state :
  assert property (sched_free |-> state[sched_free_cell][sched_free_half] == HalfCorrelate);

  // one front-end request per cycle
  a_fe_single :
  assert property ($onehot0({fe_take, fe_done, fe_free}));

  // the transform touches only halves it owns
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    a_fft_owner :
    assert property (fft_en[b] |-> state[fft_cell[b]][fft_half[b]] == HalfTransform);
  end

  // every half follows the request table, and its macros see only its owner
  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    for (genvar h = 0; h < NumHalves; h++) begin : g_half
      logic take;
      logic done;
      logic drop;
      logic spectra;
      logic release_half;
      half_state_e next;

      assign take = fe_take && fe_take_cell == cell_t'(c) && fe_take_half == half_t'(h);
      assign done = fe_done && fe_done_cell == cell_t'(c) && fe_done_half == half_t'(h);
      assign drop = fe_free && fe_free_cell == cell_t'(c) && fe_free_half == half_t'(h);
      assign spectra = fft_done && fft_done_cell == cell_t'(c) && fft_done_half == half_t'(h);
      assign release_half = sched_free && sched_free_cell == cell_t'(c)
          && sched_free_half == half_t'(h);

      always_comb begin
        next = state[c][h];
        unique case (state[c][h])
          HalfFree: if (take) next = HalfCapture;
          HalfCapture: begin
            if (drop) next = HalfFree;
            if (done) next = HalfTransform;
          end
          HalfTransform: if (spectra) next = HalfCorrelate;
          HalfCorrelate: begin
            if (release_half) next = HalfFree;
            if (take) next = HalfCapture;
          end
          default: next = state[c][h];
        endcase
      end

      // next state and reset held in registers, because Verilator mis-samples $past of this
      // generate-local variable and reports every half after the first take
      half_state_e next_q;
      logic check_q;

      always_ff @(posedge clk) begin
        next_q  <= next;
        check_q <= rst_n;
      end

      a_half_next :
      assert property (check_q |-> state[c][h] == next_q);

      for (genvar b = 0; b < NumBanks; b++) begin : g_bank
        logic owner_access;
        logic owner_write;

        assign owner_access = (state[c][h] == HalfCapture && cap_half[c] == half_t'(h)
            && cap_we[c][b])
            || (state[c][h] == HalfTransform && fft_en[b] && fft_cell[b] == cell_t'(c)
            && fft_half[b] == half_t'(h))
            || (state[c][h] == HalfCorrelate && corr_en && corr_cell == cell_t'(c)
            && corr_half == half_t'(h) && corr_bank == b[0]);
        assign owner_write = (state[c][h] == HalfCapture && cap_half[c] == half_t'(h)
            && cap_we[c][b])
            || (state[c][h] == HalfTransform && fft_en[b] && fft_we[b] && fft_cell[b] == cell_t'(c)
            && fft_half[b] == half_t'(h));

        a_macro_owner :
        assert property (macro_en[c][h][b] == owner_access);

        a_macro_write :
        assert property (macro_we[c][h][b] == owner_write);
      end
    end
  end

  // a read returns data two cycles later only when its half was in the state of its port
  for (genvar b = 0; b < NumBanks; b++) begin : g_read
    logic performed;

    assign performed = fft_en[b] && !fft_we[b] && state[fft_cell[b]][fft_half[b]] == HalfTransform;

    a_fft_read_zero :
    assert property (!performed |=> ##1 fft_rdata[b] == '0);
  end

  a_corr_read_zero :
  assert property (!(corr_en && state[corr_cell][corr_half] == HalfCorrelate) |=> ##1
      corr_rdata == '0);

  a_corr_read_only :
  assert property (corr_en |-> !corr_we);

  // every half is free after reset
  a_reset_free :
  assert property (disable iff (1'b0) $rose(
      rst_n
  ) |-> state == {(NumCells * NumHalves) {HalfFree}});

  c_reclaim :
  cover property (fe_take && state[fe_take_cell][fe_take_half] == HalfCorrelate);
  c_take_release :
  cover property (fe_take && sched_free && fe_take_cell == sched_free_cell
      && fe_take_half == sched_free_half);

endmodule

bind ykp_smem ykp_smem_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .fe_take(half.fe_take),
    .fe_take_cell(half.fe_take_cell),
    .fe_take_half(half.fe_take_half),
    .fe_done(half.fe_done),
    .fe_done_cell(half.fe_done_cell),
    .fe_done_half(half.fe_done_half),
    .fe_free(half.fe_free),
    .fe_free_cell(half.fe_free_cell),
    .fe_free_half(half.fe_free_half),
    .fft_done(half.fft_done),
    .fft_done_cell(half.fft_done_cell),
    .fft_done_half(half.fft_done_half),
    .sched_free(half.sched_free),
    .sched_free_cell(half.sched_free_cell),
    .sched_free_half(half.sched_free_half),
    .fft_en(fft_en),
    .fft_we(fft_we),
    .fft_cell(fft_cell),
    .fft_half(fft_half),
    .fft_rdata({fft_port1.rdata, fft_port0.rdata}),
    .corr_en(corr_port.en),
    .corr_we(corr_port.we),
    .corr_cell(corr_port.cell_id),
    .corr_half(corr_port.half),
    .corr_bank(corr_port.bank),
    .corr_rdata(corr_port.rdata),
    .cap_we(cap_wr.we),
    .cap_half(cap_wr.half),
    .macro_en({
      g_cell[1].g_half[3].g_bank[1].en,
      g_cell[1].g_half[3].g_bank[0].en,
      g_cell[1].g_half[2].g_bank[1].en,
      g_cell[1].g_half[2].g_bank[0].en,
      g_cell[1].g_half[1].g_bank[1].en,
      g_cell[1].g_half[1].g_bank[0].en,
      g_cell[1].g_half[0].g_bank[1].en,
      g_cell[1].g_half[0].g_bank[0].en,
      g_cell[0].g_half[3].g_bank[1].en,
      g_cell[0].g_half[3].g_bank[0].en,
      g_cell[0].g_half[2].g_bank[1].en,
      g_cell[0].g_half[2].g_bank[0].en,
      g_cell[0].g_half[1].g_bank[1].en,
      g_cell[0].g_half[1].g_bank[0].en,
      g_cell[0].g_half[0].g_bank[1].en,
      g_cell[0].g_half[0].g_bank[0].en
    }),
    .macro_we({
      g_cell[1].g_half[3].g_bank[1].we,
      g_cell[1].g_half[3].g_bank[0].we,
      g_cell[1].g_half[2].g_bank[1].we,
      g_cell[1].g_half[2].g_bank[0].we,
      g_cell[1].g_half[1].g_bank[1].we,
      g_cell[1].g_half[1].g_bank[0].we,
      g_cell[1].g_half[0].g_bank[1].we,
      g_cell[1].g_half[0].g_bank[0].we,
      g_cell[0].g_half[3].g_bank[1].we,
      g_cell[0].g_half[3].g_bank[0].we,
      g_cell[0].g_half[2].g_bank[1].we,
      g_cell[0].g_half[2].g_bank[0].we,
      g_cell[0].g_half[1].g_bank[1].we,
      g_cell[0].g_half[1].g_bank[0].we,
      g_cell[0].g_half[0].g_bank[1].we,
      g_cell[0].g_half[0].g_bank[0].we
    })
);
