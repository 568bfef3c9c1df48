module ykp_ul_host_check
  import ykp_ul_pkg::*;
(
    input  logic   [AllocBeats*AxiDataW-1:0] record,
    output alloc_t                           alloc
);

  localparam int unsigned SlotBits = 128;
  localparam int unsigned MinNzc = 31;

  logic [MaxLayers-1:0] layer_used;
  logic [MaxLayers-1:0] out_aligned;
  logic [15:0] spacing_ok;
  logic common_ok;
  logic [1:0] slot_ok;

  // field extraction
  always_comb begin
    alloc = '0;
    alloc.out_addr[0] = record[AllocOut0Lsb+:AxiAddrW];
    alloc.out_addr[1] = record[AllocOut1Lsb+:AxiAddrW];
    alloc.out_addr[2] = record[AllocOut2Lsb+:AxiAddrW];
    alloc.out_addr[3] = record[AllocOut3Lsb+:AxiAddrW];
    alloc.num_rb = record[AllocRbLsb+:RbW];
    alloc.layers = record[AllocLayersLsb+:LayerCountW];
    alloc.spacing = record[AllocSpacingLsb+:SpacingW];
    alloc.smooth = record[AllocSmoothLsb+:SmoothW];
    alloc.shortened = record[AllocShortLsb];
    alloc.occ = record[AllocOccLsb+:MaxLayers];
    for (int s = 0; s < 2; s++) begin
      alloc.slot[s].first_rb = record[AllocSlotLsb+SlotBits*s+SlotFirstRbLsb+:RbW];
      alloc.slot[s].shift = record[AllocSlotLsb+SlotBits*s+SlotShiftLsb+:MaxLayers*ShiftW];
      alloc.slot[s].root = record[AllocSlotLsb+SlotBits*s+SlotRootLsb+:NzcW];
      alloc.slot[s].nzc = record[AllocSlotLsb+SlotBits*s+SlotNzcLsb+:NzcW];
      alloc.slot[s].phase_list =
          record[AllocSlotLsb+SlotBits*s+SlotListLsb+:PhaseListLen*PhaseCodeW];
    end
    alloc.valid = common_ok && slot_ok == 2'b11;
  end

  // cyclic shift differences allowed for each spacing, as a mask over 0 to 11
  always_comb begin
    unique case (alloc.spacing)
      3'd2: spacing_ok = 16'h0040;
      3'd3: spacing_ok = 16'h0110;
      3'd4: spacing_ok = 16'h0248;
      3'd6: spacing_ok = 16'h0554;
      default: spacing_ok = '0;
    endcase
  end

  for (genvar l = 0; l < MaxLayers; l++) begin : g_layer
    assign layer_used[l]  = alloc.layers > LayerCountW'(l);
    assign out_aligned[l] = !layer_used[l] || alloc.out_addr[l][3:0] == '0;
  end

  // fields common to both slots
  always_comb begin
    common_ok = 1'b1;
    if (alloc.num_rb == '0 || alloc.num_rb > RbW'(MaxRb)) common_ok = 1'b0;
    if (alloc.layers == '0 || alloc.layers > LayerCountW'(MaxLayers)) common_ok = 1'b0;
    if (!(alloc.spacing inside {3'd1, 3'd2, 3'd3, 3'd4, 3'd6})) common_ok = 1'b0;
    if (alloc.layers > LayerCountW'(alloc.spacing)) common_ok = 1'b0;
    if (!alloc.smooth[0] || alloc.smooth < SmoothW'(3)) common_ok = 1'b0;
    if (out_aligned != '1) common_ok = 1'b0;
  end

  // per-slot band edge, shifts, separability and root
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [RbW:0] band_end;
    logic [ScW-1:0] width;
    logic [MaxLayers-1:0] shift_ok;
    logic [MaxLayers-1:0][MaxLayers-1:0] pair_ok;
    logic root_ok;

    assign band_end = {1'b0, alloc.slot[s].first_rb} + {1'b0, alloc.num_rb};
    assign width = subcarriers(alloc.num_rb);

    for (genvar l = 0; l < MaxLayers; l++) begin : g_shift
      assign shift_ok[l] = !layer_used[l] || alloc.slot[s].shift[l] <= ShiftW'(11);
      for (genvar m = 0; m < MaxLayers; m++) begin : g_pair
        if (m > l) begin : g_upper
          logic [  ShiftW:0] diff;
          logic [ShiftW-1:0] diff_mod;
          assign diff = {1'b0, alloc.slot[s].shift[l]} - {1'b0, alloc.slot[s].shift[m]};
          assign diff_mod = diff[ShiftW] ? ShiftW'(diff + (ShiftW + 1)'(12)) : diff[ShiftW-1:0];
          assign pair_ok[l][m] = !layer_used[m] || (diff_mod < ShiftW'(12) && spacing_ok[diff_mod]);
        end else begin : g_lower
          assign pair_ok[l][m] = 1'b1;
        end
      end
    end

    // the reference generator's reciprocal of N_ZC needs N_ZC of at least 31, the smallest length
    // of a base sequence of three resource blocks
    assign root_ok = alloc.num_rb < RbW'(3) || (alloc.slot[s].root != '0
        && alloc.slot[s].root < alloc.slot[s].nzc && alloc.slot[s].nzc >= NzcW'(MinNzc)
        && ScW'(alloc.slot[s].nzc) < width);

    assign slot_ok[s] = band_end <= (RbW + 1)'(MaxRb) && shift_ok == '1 && pair_ok == '1 && root_ok;
  end

endmodule
