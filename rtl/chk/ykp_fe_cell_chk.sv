module ykp_fe_cell_chk
  import ykp_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    take_reclaims,
    input logic                                    reclaim_pend_q,
    input logic                                    capture_complete,
    input logic                                    done_evt_q,
    input logic                                    close_late,
    input logic                                    close_abort,
    input logic                                    incomplete_evt_q,
    input logic                                    start_now,
    input logic                                    start_skip,
    input logic                                    start_capture,
    input logic                                    start_overrun,
    input logic                                    overrun_evt_q,
    input logic                                    abort_cap_evt_q,
    input logic                                    abort_arm_evt_q,
    input logic                                    cell_abort,
    input logic                                    armed_q,
    input logic                                    cap_active_q,
    input logic  [            3:0]                 done_pend_q,
    input logic  [            3:0]                 done_set,
    input logic  [            3:0]                 free_pend_q,
    input logic  [            3:0]                 free_set,
    input logic                                    evt_valid,
    input logic                                    evt_pop,
    input logic  [   NumBanks-1:0]                 cap_we,
    input half_t                                   cap_half,
    input logic  [   NumBanks-1:0][ BankAddrW-1:0] cap_addr,
    input logic  [   NumBanks-1:0][     WordW-1:0] cap_data,
    input logic                                    cap_short_q,
    input logic                                    complete_any,
    input half_t                                   complete_half,
    input logic  [NumAntennas-1:0][EnergyLenW-1:0] job_energy_len
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a pending event is never overwritten before it is sent
  a_reclaim_kept :
  assert property (take_reclaims |-> !reclaim_pend_q);
  a_done_kept :
  assert property (capture_complete |-> !done_evt_q);
  a_incomplete_kept :
  assert property (close_late |-> !incomplete_evt_q);
  a_overrun_kept :
  assert property (start_overrun |-> !overrun_evt_q);
  a_abort_cap_kept :
  assert property (close_abort |-> !abort_cap_evt_q);
  a_abort_arm_kept :
  assert property (cell_abort && armed_q |-> !abort_arm_evt_q);

  // a half is never asked to change twice
  a_done_once :
  assert property ((done_set & done_pend_q) == '0);
  a_free_once :
  assert property ((free_set & free_pend_q) == '0);

  // an occasion that starts during a capture leaves the capture running
  a_skip_alone :
  assert property (start_skip |-> !start_capture && !start_overrun);
  a_skip_keeps_capture :
  assert property (start_skip && !close_late && !capture_complete |=> cap_active_q);
  a_start_idle :
  assert property (start_capture |-> !cap_active_q);
  c_skip :
  cover property (start_now && start_skip);

  a_pop_valid :
  assert property (evt_pop |-> evt_valid);

  // an abort leaves nothing armed or capturing
  a_abort_clears :
  assert property (cell_abort ##1 cell_abort |-> !armed_q && !cap_active_q);

  // block energy of the written words, recomputed
  localparam int unsigned RefEnergyW = 48;

  logic [RefEnergyW-1:0] ref_energy_q[NumHalves][NumAntennas];

  function automatic logic [RefEnergyW-1:0] word_energy(input logic [WordW-1:0] word);
    logic [RefEnergyW-1:0] sum;
    sum = '0;
    for (int k = 0; k < 4; k++) begin
      sum += RefEnergyW'($signed(word[16*k+:16]) * $signed(word[16*k+:16]));
    end
    return sum;
  endfunction

  function automatic int ref_length(input logic [RefEnergyW-1:0] value);
    int length;
    length = 0;
    for (int b = 0; b < RefEnergyW; b++) begin
      if (value[b]) begin
        length = b + 1;
      end
    end
    return length;
  endfunction

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (cap_we[b]) begin
        if (cap_addr[b][6:0] == '0 && (cap_short_q || cap_addr[b][8:7] == '0)) begin
          ref_energy_q[cap_half][2*cap_addr[b][BankAddrW-1]+b] <= word_energy(cap_data[b]);
        end else begin
          ref_energy_q[cap_half][2*cap_addr[b][BankAddrW-1]+b] <=
              ref_energy_q[cap_half][2*cap_addr[b][BankAddrW-1]+b] + word_energy(cap_data[b]);
        end
      end
    end
  end

  for (genvar a = 0; a < NumAntennas; a++) begin : g_energy
    a_job_energy :
    assert property (complete_any |-> int'(job_energy_len[a]) == ref_length(
        ref_energy_q[complete_half][a]
    ));
  end

endmodule

bind ykp_fe_cell ykp_fe_cell_chk u_chk (
    .*,
    .job_energy_len(job_in.energy_len)
);
