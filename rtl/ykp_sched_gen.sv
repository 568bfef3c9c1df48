module ykp_sched_gen
  import ykp_pkg::*;
#(
    parameter cell_t Cell = '0
) (
    input logic clk,
    input logic rst_n,

    // head of the cell's processing queue
    input logic head_valid,
    input slot_t head_slot,
    input logic head_two_reps,
    input logic head_short,
    input logic [RootCountW-1:0] head_root_count,
    input exp_t head_emax,
    input logic [1:0][NumAntennas-1:0][ExpW-1:0] head_exponent,
    input half_t [1:0] head_half,

    // root list lookup
    output logic lookup_req,
    output root_pos_t lookup_pos,
    output slot_t lookup_slot,
    input logic lookup_grant,
    input logic lookup_data_valid,
    input root_t lookup_data,

    // candidate item and its grant
    output logic  cand_valid,
    output item_t cand_item,
    output logic  busy,
    input  logic  grant,

    // every item of the head issued, reported a cycle after the last grant
    output logic  finished,
    output slot_t finished_slot
);

  logic active_q;
  slot_t slot_q;
  logic two_reps_q;
  logic short_q;
  logic [RootCountW-1:0] root_count_q;
  exp_t emax_q;
  logic [1:0][NumAntennas-1:0][ExpW-1:0] exponent_q;
  half_t [1:0] half_q;

  root_pos_t pos_q;
  ant_t antenna_q;
  logic rep_q;
  logic need_lookup_q;
  logic lookup_wait_q;
  logic have_root_q;
  root_t root_q;

  logic live;
  logic last_rep;
  logic last_antenna;
  logic last_root;
  logic root_end;
  logic load;
  logic done;
  logic done_q;

  assign live = active_q && head_valid && head_slot == slot_q;
  // the head stays queued in the cycle after its last grant, so it is not taken again then
  assign load = !active_q && head_valid && !done_q;

  assign last_rep = !two_reps_q || rep_q;
  assign last_antenna = antenna_q == ant_t'(NumAntennas - 1);
  assign root_end = last_rep && last_antenna;
  assign last_root = RootCountW'(pos_q) + RootCountW'(1) >= root_count_q;

  assign lookup_req = live && need_lookup_q;
  assign lookup_pos = pos_q;
  assign lookup_slot = slot_q;

  assign cand_valid = live && have_root_q;
  assign busy = live && !have_root_q;

  assign done = grant && root_end && last_root;
  assign finished = done_q;
  assign finished_slot = slot_q;

  // candidate fields
  always_comb begin
    cand_item = '0;
    cand_item.kind = ItemIfft;
    cand_item.cell_id = Cell;
    cand_item.slot = slot_q;
    cand_item.root_pos = pos_q;
    cand_item.root = root_q;
    cand_item.antenna = antenna_q;
    cand_item.rep = rep_q;
    cand_item.half = half_q[rep_q];
    cand_item.short_seq = short_q;
    cand_item.align_shift = ExpW'(emax_q - exp_t'(exponent_q[rep_q][antenna_q]));
    cand_item.root_exp = emax_q;
    cand_item.pdp_buf = 1'b0;
    cand_item.first = antenna_q == '0 && !rep_q;
    cand_item.last = root_end;
    cand_item.status = StatusOk;
  end

  // occasion parameters, taken when the occasion reaches the head
  always_ff @(posedge clk) begin
    if (load) begin
      slot_q <= head_slot;
      two_reps_q <= head_two_reps;
      short_q <= head_short;
      root_count_q <= head_root_count;
      emax_q <= head_emax;
      exponent_q <= head_exponent;
      half_q <= head_half;
    end
  end

  // enumeration: roots, then antennas, then repetitions
  always_ff @(posedge clk) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      pos_q <= '0;
      antenna_q <= '0;
      rep_q <= 1'b0;
      need_lookup_q <= 1'b0;
      lookup_wait_q <= 1'b0;
      have_root_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
      pos_q <= '0;
      antenna_q <= '0;
      rep_q <= 1'b0;
      need_lookup_q <= 1'b1;
      lookup_wait_q <= 1'b0;
      have_root_q <= 1'b0;
    end else if (active_q && !live) begin
      active_q <= 1'b0;
      need_lookup_q <= 1'b0;
      lookup_wait_q <= 1'b0;
      have_root_q <= 1'b0;
    end else begin
      if (lookup_req && lookup_grant) begin
        need_lookup_q <= 1'b0;
        lookup_wait_q <= 1'b1;
      end
      if (lookup_wait_q && lookup_data_valid) begin
        lookup_wait_q <= 1'b0;
        have_root_q   <= 1'b1;
      end
      if (grant) begin
        if (!root_end) begin
          rep_q <= !last_rep;
          if (last_rep) antenna_q <= antenna_q + ant_t'(1);
        end else if (last_root) begin
          active_q <= 1'b0;
          have_root_q <= 1'b0;
        end else begin
          rep_q <= 1'b0;
          antenna_q <= '0;
          pos_q <= pos_q + root_pos_t'(1);
          have_root_q <= 1'b0;
          need_lookup_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_wait_q && lookup_data_valid) root_q <= lookup_data;
  end

endmodule
