module ykp_ul_ref_recip_equiv
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic item_valid,
    input item_t item_data,
    input logic rd_ready,
    input logic chest_ready,
    input logic mmse_ready,
    input logic eq_ready,
    input logic wr_ready,
    input logic refseq_ready,
    input logic [NumCells-1:0] abort
);

  localparam int unsigned RecipW = 24;
  localparam int unsigned RecipBits = 29;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned Stages = 6;
  localparam int unsigned NzcLsb = PhaseListLen * PhaseCodeW;
  localparam int unsigned NumRbLsb = NzcLsb + 2 * NzcW;
  localparam int unsigned MinNzc = 31;
  localparam int unsigned MinZcRb = 3;

  ykp_ul_item_if item_design ();
  ykp_ul_item_if item_mutant ();
  ykp_ul_ref_if refseq_design ();
  ykp_ul_ref_if refseq_mutant ();
  ykp_ul_ctl_if ctl_design ();
  ykp_ul_ctl_if ctl_mutant ();

  always_comb begin
    item_design.valid = item_valid;
    item_design.item = item_data;
    item_design.rd_ready = rd_ready;
    item_design.chest_ready = chest_ready;
    item_design.mmse_ready = mmse_ready;
    item_design.eq_ready = eq_ready;
    item_design.wr_ready = wr_ready;
    refseq_design.ready = refseq_ready;
    ctl_design.abort = abort;

    item_mutant.valid = item_valid;
    item_mutant.item = item_data;
    item_mutant.rd_ready = rd_ready;
    item_mutant.chest_ready = chest_ready;
    item_mutant.mmse_ready = mmse_ready;
    item_mutant.eq_ready = eq_ready;
    item_mutant.wr_ready = wr_ready;
    refseq_mutant.ready = refseq_ready;
    ctl_mutant.abort = abort;
  end

  ykp_ul_ref u_design (
      .clk   (clk),
      .rst_n (rst_n),
      .item  (item_design.refgen),
      .refseq(refseq_design.refgen),
      .ctl   (ctl_design.refgen)
  );

  ykp_ul_ref_mutant u_mutant (
      .clk   (clk),
      .rst_n (rst_n),
      .item  (item_mutant.refgen),
      .refseq(refseq_mutant.refgen),
      .ctl   (ctl_mutant.refgen)
  );

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // the host refuses an allocation of 3 or more resource blocks with N_ZC below 31 (Uplink
  // equalizer interface, section Allocation records); powers of two from 32 up remain allowed
  always_comb begin
    if (item_valid && item_data.num_rb >= RbW'(MinZcRb)) assume (item_data.nzc >= NzcW'(MinNzc));
  end

  // registers outside the division and the multiplier
  logic same_queue;
  logic same_control;
  logic same_item;
  logic same_pipe;
  logic same_output;
  logic [FifoDepth-1:0] same_entry;
  logic same_state;

  assign same_queue = u_design.u_queue.valid_q == u_mutant.u_queue.valid_q &&
      u_design.u_queue.cell_q == u_mutant.u_queue.cell_q &&
      u_design.u_queue.data_q == u_mutant.u_queue.data_q;

  assign same_control = u_design.prep_run_q == u_mutant.prep_run_q &&
      u_design.prep_done_q == u_mutant.prep_done_q &&
      u_design.prep_cell_q == u_mutant.prep_cell_q &&
      u_design.prep_bit_q == u_mutant.prep_bit_q &&
      u_design.active_q == u_mutant.active_q &&
      u_design.pass_q == u_mutant.pass_q &&
      u_design.k_q == u_mutant.k_q &&
      u_design.m_q == u_mutant.m_q;

  assign same_item = u_design.cell_q == u_mutant.cell_q && u_design.zc_q == u_mutant.zc_q &&
      u_design.last_k_q == u_mutant.last_k_q && u_design.nzc_q == u_mutant.nzc_q &&
      u_design.root_q == u_mutant.root_q && u_design.list_q == u_mutant.list_q &&
      u_design.p_q == u_mutant.p_q && u_design.s_q == u_mutant.s_q;

  assign same_pipe = u_design.side_valid_q == u_mutant.side_valid_q &&
      u_design.side_q == u_mutant.side_q &&
      u_design.index_q == u_mutant.index_q &&
      u_design.sin_index_q == u_mutant.sin_index_q &&
      u_design.cos_index_q == u_mutant.cos_index_q &&
      u_design.sin_negate_q == u_mutant.sin_negate_q &&
      u_design.cos_negate_q == u_mutant.cos_negate_q &&
      u_design.sin_negate_t == u_mutant.sin_negate_t &&
      u_design.cos_negate_t == u_mutant.cos_negate_t &&
      u_design.u_sine.value == u_mutant.u_sine.value &&
      u_design.u_cosine.value == u_mutant.u_cosine.value;

  assign same_output = u_design.fifo_count_q == u_mutant.fifo_count_q &&
      u_design.cell_count_q == u_mutant.cell_count_q &&
      u_design.u_fifo.wr_ptr_q == u_mutant.u_fifo.wr_ptr_q &&
      u_design.u_fifo.rd_ptr_q == u_mutant.u_fifo.rd_ptr_q &&
      u_design.u_fifo.count_q == u_mutant.u_fifo.count_q;

  for (genvar e = 0; e < FifoDepth; e++) begin : g_entry
    assign same_entry[e] = u_design.u_fifo.entry_q[e] == u_mutant.u_fifo.entry_q[e];
  end

  assign same_state = same_queue && same_control && same_item && same_pipe && same_output &&
      &same_entry;

  // division and multiplier
  logic [NzcW:0] design_rem;
  logic [NzcW:0] mutant_rem;
  logic [RecipW-1:0] design_quotient;
  logic [RecipW-1:0] mutant_quotient;
  logic [RecipW-1:0] design_recip;
  logic [RecipW-1:0] mutant_recip;
  logic same_first;
  logic same_sums;
  logic same_product;

  assign design_rem = u_design.prep_rem_q;
  assign mutant_rem = u_mutant.prep_rem_q;
  assign design_quotient = u_design.prep_recip_q;
  assign mutant_quotient = u_mutant.prep_recip_q;
  assign design_recip = u_design.recip_q;
  assign mutant_recip = u_mutant.recip_q;

  assign same_first = u_design.u_mult.low_low_q == u_mutant.u_mult.low_low_q &&
      u_design.u_mult.low_high_q == u_mutant.u_mult.low_high_q &&
      u_design.u_mult.high_low_q == u_mutant.u_mult.high_low_q &&
      u_design.u_mult.high_high_q == u_mutant.u_mult.high_high_q;

  assign same_sums =
      u_design.u_mult.g_three_stages.high_sum_q == u_mutant.u_mult.g_three_stages.high_sum_q &&
      u_design.u_mult.g_three_stages.low_sum_q == u_mutant.u_mult.g_three_stages.low_sum_q;

  assign same_product = u_design.u_mult.product == u_mutant.u_mult.product;

  // both copies power up in one and the same state
  always_comb begin
    if (!started_q) begin
      assume (same_state);
      assume (design_rem == mutant_rem && design_quotient == mutant_quotient);
      assume (design_recip == mutant_recip);
      assume (same_first && same_sums && same_product);
    end
  end

  function automatic logic power_of_two(input logic [NzcW:0] value);
    return value != '0 && (value & (value - 1'b1)) == '0;
  endfunction

  // equal, or the exact 2^(28-n) of N_ZC = 2^n against one less
  function automatic logic recip_pair(input logic [NzcW-1:0] nzc, input logic [RecipW-1:0] exact,
                                      input logic [RecipW-1:0] other);
    logic power_pair;
    power_pair = 1'b0;
    for (int n = 5; n <= 10; n++) begin
      if (nzc == NzcW'(1 << n) && exact == RecipW'(1 << (28 - n)) && other == exact - 1'b1) begin
        power_pair = 1'b1;
      end
    end
    return exact == other || power_pair;
  endfunction

  function automatic logic [RecipBits-1:0] shift_down(input logic [RecipBits-1:0] value,
                                                      input logic [NzcW-1:0] nzc);
    shift_down = '0;
    for (int n = 0; n < NzcW; n++) begin
      if (nzc == NzcW'(1 << n)) shift_down = value >> n;
    end
  endfunction

  // head item and the division of the design copy
  logic [NzcW-1:0] head_nzc;
  logic [RbW-1:0] head_rb;
  logic [NzcW-1:0] tail_nzc;
  logic [RbW-1:0] tail_rb;
  logic head_power;
  logic [NzcW-1:0] head_low_bit;
  logic prep_run;
  logic prep_busy;
  logic [4:0] prep_steps;
  logic [RecipBits-1:0] dividend;
  logic [RecipBits-1:0] exact_quotient;
  logic [NzcW:0] exact_rem;
  logic diverged;
  logic rem_shape;

  assign head_nzc = u_design.u_queue.data_q[0][NzcLsb+:NzcW];
  assign head_rb = u_design.u_queue.data_q[0][NumRbLsb+:RbW];
  assign tail_nzc = u_design.u_queue.data_q[1][NzcLsb+:NzcW];
  assign tail_rb = u_design.u_queue.data_q[1][NumRbLsb+:RbW];
  assign head_power = power_of_two({1'b0, head_nzc});
  assign head_low_bit = head_nzc & (~head_nzc + 1'b1);
  assign prep_run = u_design.prep_run_q;
  assign prep_busy = u_design.prep_run_q || u_design.prep_done_q;
  assign prep_steps = 5'(RecipBits - 1) - u_design.prep_bit_q;
  assign dividend = (prep_steps == '0) ? '0 : RecipBits'(1) << (prep_steps - 1'b1);
  assign exact_quotient = shift_down(dividend, head_nzc);
  assign exact_rem = (NzcW + 1)'(dividend & RecipBits'(head_nzc - 1'b1));
  assign diverged = head_power && exact_quotient != '0;

  // a remainder is either a power of two below the lowest set bit of N_ZC or a multiple of that
  // bit, so a trial can equal N_ZC only when N_ZC is a power of two
  logic rem_low_power;
  logic rem_multiple;

  assign rem_low_power = power_of_two(design_rem) && design_rem < {1'b0, head_low_bit};
  assign rem_multiple = (design_rem & {1'b0, head_low_bit - 1'b1}) == '0;
  assign rem_shape = design_rem < {1'b0, head_nzc} && (rem_multiple || rem_low_power);

  // multiplier operands equal in both copies
  logic [3:1] recip_same_q = '1;
  always_ff @(posedge clk) begin
    recip_same_q <= {recip_same_q[2:1], design_recip == mutant_recip};
  end

  // ports
  always_ff @(posedge clk) begin
    if (started_q) begin
      ap_ref_ready : assert (item_design.ref_ready == item_mutant.ref_ready);
      ap_valid : assert (refseq_design.valid == refseq_mutant.valid);
      ap_value : assert (refseq_design.value == refseq_mutant.value);
      ap_last : assert (refseq_design.last == refseq_mutant.last);
      ap_cell : assert (refseq_design.cell_id == refseq_mutant.cell_id);
      ap_busy : assert (ctl_design.ref_busy == ctl_mutant.ref_busy);
    end
  end

  // strengthening, each proved like the port checks
  always_ff @(posedge clk) begin
    if (started_q) begin
      ap_same_state : assert (same_state);

      ap_head_rule :
      assert (!u_design.u_queue.valid_q[0] || head_rb < RbW'(MinZcRb) || head_nzc >= NzcW'(MinNzc));
      ap_tail_rule :
      assert (!u_design.u_queue.valid_q[1] || tail_rb < RbW'(MinZcRb) || tail_nzc >= NzcW'(MinNzc));

      ap_prep_head :
      assert (!prep_busy ||
              (u_design.u_queue.valid_q[0] && u_design.prep_cell_q == u_design.u_queue.cell_q[0]));
      ap_prep_one : assert (!(prep_run && u_design.prep_done_q));
      ap_prep_zc : assert (!prep_run || head_rb >= RbW'(MinZcRb));
      ap_prep_bit : assert (!prep_run || u_design.prep_bit_q <= 5'(RecipBits - 1));
      ap_prep_first :
      assert (!prep_run || prep_steps != '0 || (design_rem == '0 && design_quotient == '0));
      ap_prep_shape : assert (!prep_run || rem_shape);
      ap_prep_exact :
      assert (!prep_run || !head_power ||
              (design_rem == exact_rem && design_quotient == RecipW'(exact_quotient)));
      ap_prep_equal :
      assert (!prep_run || diverged ||
              (design_rem == mutant_rem && design_quotient == mutant_quotient));
      ap_prep_diverged :
      assert (!prep_run || !diverged ||
              (design_rem == '0 && mutant_rem == {1'b0, head_nzc} &&
               mutant_quotient == design_quotient - 1'b1));
      ap_prep_done :
      assert (!u_design.prep_done_q || recip_pair(head_nzc, design_quotient, mutant_quotient));
      ap_recip : assert (recip_pair(u_design.nzc_q, design_recip, mutant_recip));

      ap_mult_first : assert (!recip_same_q[1] || same_first);
      ap_mult_sums : assert (!recip_same_q[2] || same_sums);
      ap_mult_product : assert (!recip_same_q[3] || same_product);
    end
  end

  // the two reciprocals differ while samples of the item stream
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cp_recip_differs : cover (u_design.active_q && design_recip != mutant_recip);
      cp_phase_differs :
      cover (u_design.issue && u_design.zc_q && u_design.p_q != '0 &&
             u_design.p_q < u_design.nzc_q && design_recip != mutant_recip);
      cp_sample_out :
      cover (refseq_design.valid && refseq_ready && u_design.zc_q &&
             design_recip != mutant_recip && u_design.k_q > ScW'(Stages + 2));
    end
  end

endmodule
