package ykp_ul_pkg;

  // block size
  localparam int unsigned NumCells = 2;
  localparam int unsigned NumAntennas = 4;
  localparam int unsigned MaxLayers = 4;
  localparam int unsigned MaxAllocs = 16;
  localparam int unsigned NumDescSlots = 2;
  localparam int unsigned MaxRb = 100;
  localparam int unsigned RbSubcarriers = 12;
  localparam int unsigned ChunkSubcarriers = 48;
  localparam int unsigned PhaseListLen = 24;
  localparam int unsigned ReturnBeats = 256;

  localparam int unsigned CellW = 1;
  localparam int unsigned DescSlotW = 1;
  localparam int unsigned AllocW = 4;
  localparam int unsigned AllocCountW = 5;
  localparam int unsigned LayerW = 2;
  localparam int unsigned LayerCountW = 3;
  localparam int unsigned RbW = 7;
  localparam int unsigned ScW = 11;
  localparam int unsigned ChunkW = 5;
  localparam int unsigned SymbolW = 4;
  localparam int unsigned SpacingW = 3;
  localparam int unsigned SmoothW = 4;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned NzcW = 11;
  localparam int unsigned PhaseCodeW = 2;

  // number formats
  localparam int unsigned SampleW = 16;
  localparam int unsigned CplxW = 2 * SampleW;
  localparam int unsigned RefW = 16;
  localparam int unsigned ChanW = 16;
  localparam int unsigned SigmaW = 24;
  localparam int unsigned ScaleW = 6;
  localparam int unsigned WeightW = 16;
  localparam int unsigned WeightExpW = 6;
  localparam int unsigned AngleW = 24;
  localparam int unsigned NoiseW = 32;
  localparam int unsigned PowerW = 32;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned GainW = 16;

  // bus widths
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 1;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSize = 4;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned PageBytes = 4096;

  // read and write ids
  localparam logic [AxiIdW-1:0] ReadIdGrid = 1'b0;
  localparam logic [AxiIdW-1:0] ReadIdHost = 1'b1;

  // descriptor, allocation and record layout
  localparam int unsigned AllocBeats = 4;
  localparam int unsigned RecordBeats = 4;
  // verilator lint_off UNUSEDPARAM
  // the bound checkers are its only users
  localparam int unsigned MaxFetchBeats = MaxAllocs * AllocBeats;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned FetchBeatsW = 7;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned RingLog2W = 4;
  localparam int unsigned RingLog2Max = 12;
  localparam int unsigned StrideW = 24;
  localparam int unsigned MinStride = 19200;

  // configuration widths
  localparam int unsigned TagW = 16;
  localparam int unsigned SeqW = 16;
  localparam int unsigned CountW = 16;
  localparam int unsigned BudgetW = 20;
  localparam int unsigned CellWeightW = 4;
  localparam int unsigned ItemCountW = 8;

  typedef logic [CellW-1:0] cell_t;
  typedef logic [AxiAddrW-1:0] addr_t;
  typedef logic [AxiDataW-1:0] beat_t;
  typedef logic [TagW-1:0] tag_t;

  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } sample_t;

  typedef struct packed {
    logic signed [RefW-1:0] q;
    logic signed [RefW-1:0] i;
  } ref_t;

  typedef struct packed {
    logic signed [ChanW-1:0] q;
    logic signed [ChanW-1:0] i;
  } chan_t;

  typedef struct packed {
    logic signed [WeightW-1:0] q;
    logic signed [WeightW-1:0] i;
  } weight_t;

  // cyclic prefix codes of the descriptor
  typedef enum logic [1:0] {
    CpNormal   = 2'd0,
    CpExtended = 2'd1
  } cp_e;

  // record types
  typedef enum logic [7:0] {
    RecItem      = 8'd1,
    RecSummary   = 8'd2,
    RecDescError = 8'd3
  } rec_type_e;

  // item status flags of a record
  localparam int unsigned StatusW = 8;
  localparam int unsigned StatusInvalid = 0;
  localparam int unsigned StatusReadError = 1;
  localparam int unsigned StatusWriteError = 2;
  localparam int unsigned StatusExpired = 3;
  localparam int unsigned StatusAborted = 4;

  // interrupt status bits of a cell
  localparam int unsigned IrqW = 6;
  localparam int unsigned IrqSummary = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqFetchError = 2;
  localparam int unsigned IrqReportError = 3;
  localparam int unsigned IrqOverflow = 4;
  localparam int unsigned IrqAbortDone = 5;

  // descriptor fields, bit positions within its 128-bit word
  localparam int unsigned DescGridLsb = 0;
  localparam int unsigned DescStrideLsb = 40;
  localparam int unsigned DescAllocAddrLsb = 64;
  localparam int unsigned DescAllocCountLsb = 104;
  localparam int unsigned DescCpLsb = 109;
  localparam int unsigned DescTagLsb = 112;

  // allocation record fields, bit positions within its 512 bits (beat b at 128 b)
  localparam int unsigned AllocOut0Lsb = 0;
  localparam int unsigned AllocOut1Lsb = 40;
  localparam int unsigned AllocOut2Lsb = 80;
  localparam int unsigned AllocOut3Lsb = 128;
  localparam int unsigned AllocRbLsb = 168;
  localparam int unsigned AllocLayersLsb = 176;
  localparam int unsigned AllocSpacingLsb = 180;
  localparam int unsigned AllocSmoothLsb = 184;
  localparam int unsigned AllocShortLsb = 188;
  localparam int unsigned AllocOccLsb = 192;
  localparam int unsigned AllocSlotLsb = 256;
  localparam int unsigned SlotFirstRbLsb = 0;
  localparam int unsigned SlotShiftLsb = 16;
  localparam int unsigned SlotRootLsb = 32;
  localparam int unsigned SlotNzcLsb = 48;
  localparam int unsigned SlotListLsb = 64;

  // per-slot fields of an allocation
  typedef struct packed {
    logic [RbW-1:0] first_rb;
    logic [MaxLayers-1:0][ShiftW-1:0] shift;
    logic [NzcW-1:0] root;
    logic [NzcW-1:0] nzc;
    logic [PhaseListLen-1:0][PhaseCodeW-1:0] phase_list;
  } alloc_slot_t;

  // an allocation record as the host hands it out
  typedef struct packed {
    logic valid;
    logic [MaxLayers-1:0][AxiAddrW-1:0] out_addr;
    logic [RbW-1:0] num_rb;
    logic [LayerCountW-1:0] layers;
    logic [SpacingW-1:0] spacing;
    logic [SmoothW-1:0] smooth;
    logic shortened;
    logic [MaxLayers-1:0] occ;
    alloc_slot_t [1:0] slot;
  } alloc_t;

  // one item (allocation and slot) as the scheduler issues it to the pipeline
  typedef struct packed {
    cell_t cell_id;
    logic [DescSlotW-1:0] desc_slot;
    logic [AllocW-1:0] alloc;
    logic slot;
    tag_t tag;
    addr_t grid_addr;
    logic [StrideW-1:0] stride;
    logic ext_cp;
    logic shortened;
    logic [RbW-1:0] first_rb;
    logic [RbW-1:0] num_rb;
    logic [LayerCountW-1:0] layers;
    logic [SpacingW-1:0] spacing;
    logic [SmoothW-1:0] smooth;
    logic [MaxLayers-1:0] occ_neg;
    logic [MaxLayers-1:0][ShiftW-1:0] shift;
    logic [NzcW-1:0] root;
    logic [NzcW-1:0] nzc;
    logic [PhaseListLen-1:0][PhaseCodeW-1:0] phase_list;
    logic [MaxLayers-1:0][AxiAddrW-1:0] out_addr;
    logic [NoiseW-1:0] noise_floor;
  } item_t;

  // record requests that do not pass through the pipeline
  typedef enum logic [1:0] {
    NoteSkip      = 2'd0,
    NoteSummary   = 2'd1,
    NoteDescError = 2'd2
  } note_kind_e;

  typedef struct packed {
    note_kind_e kind;
    cell_t cell_id;
    tag_t tag;
    logic [AllocW-1:0] alloc;
    logic slot;
    logic [StatusW-1:0] status;
    logic [RingIdxW-1:0] desc_index;
    logic [ItemCountW-1:0] completed;
    logic [ItemCountW-1:0] expired;
    logic [ItemCountW-1:0] invalid;
    logic [ItemCountW-1:0] aborted;
  } note_t;

  // statistics of one item for its record
  typedef struct packed {
    logic [NoiseW-1:0] noise;
    logic [MaxLayers-1:0][PowerW-1:0] power;
    logic signed [MaxLayers-1:0][OffsetW-1:0] offset;
  } est_t;

  // subcarriers of an item
  function automatic logic [ScW-1:0] subcarriers(input logic [RbW-1:0] num_rb);
    return ScW'(num_rb) * ScW'(RbSubcarriers);
  endfunction

  // chunks of 48 subcarriers, the last one shorter
  function automatic logic [ChunkW-1:0] chunk_count(input logic [RbW-1:0] num_rb);
    return ChunkW'((num_rb + RbW'(3)) >> 2);
  endfunction

  // subcarriers of chunk c
  function automatic logic [5:0] chunk_length(input logic [RbW-1:0] num_rb,
                                              input logic [ChunkW-1:0] chunk);
    logic [RbW-1:0] rb_left;
    rb_left = num_rb - RbW'({chunk, 2'b00});
    return (rb_left >= RbW'(4)) ? 6'd48 : 6'(rb_left) * 6'd12;
  endfunction

  // symbol of the slot's DMRS within the subframe
  function automatic logic [SymbolW-1:0] dmrs_symbol(input logic ext_cp, input logic slot);
    if (ext_cp) return slot ? SymbolW'(8) : SymbolW'(2);
    return slot ? SymbolW'(10) : SymbolW'(3);
  endfunction

  // data symbols of a slot: six (normal CP) or five (extended), one fewer in a shortened slot 1
  function automatic logic [2:0] data_symbol_count(input logic ext_cp, input logic shortened,
                                                   input logic slot);
    logic [2:0] count;
    count = ext_cp ? 3'd5 : 3'd6;
    if (shortened && slot) count = count - 3'd1;
    return count;
  endfunction

  // subframe symbol of data symbol j (0 first) of a slot
  function automatic logic [SymbolW-1:0] data_symbol(input logic ext_cp, input logic slot,
                                                     input logic [2:0] index);
    logic [SymbolW-1:0] base;
    logic [SymbolW-1:0] offset;
    base = ext_cp ? (slot ? SymbolW'(6) : SymbolW'(0)) : (slot ? SymbolW'(7) : SymbolW'(0));
    if (ext_cp) offset = (index >= 3'd2) ? SymbolW'(index) + SymbolW'(1) : SymbolW'(index);
    else offset = (index >= 3'd3) ? SymbolW'(index) + SymbolW'(1) : SymbolW'(index);
    return base + offset;
  endfunction

  // index of the slot's first data symbol in the output layout
  function automatic logic [SymbolW-1:0] output_symbol_base(input logic ext_cp, input logic slot);
    if (!slot) return '0;
    return ext_cp ? SymbolW'(5) : SymbolW'(6);
  endfunction

  // address sum in carry-select segments, because a ripple over all 40 bits does not meet the clock
  localparam int unsigned AddrSegmentW = 10;
  localparam int unsigned AddrSegments = AxiAddrW / AddrSegmentW;

  function automatic addr_t add_address(input addr_t a, input addr_t b);
    addr_t sum;
    logic carry;
    logic [AddrSegmentW:0] plain;
    logic [AddrSegmentW:0] carried;
    carry = 1'b0;
    for (int k = 0; k < AddrSegments; k++) begin
      plain = (AddrSegmentW + 1)'(a[k*AddrSegmentW+:AddrSegmentW])
          + (AddrSegmentW + 1)'(b[k*AddrSegmentW+:AddrSegmentW]);
      carried = plain + 1'b1;
      sum[k*AddrSegmentW+:AddrSegmentW] = carry ? carried[AddrSegmentW-1:0] : plain[AddrSegmentW-1:0];
      carry = carry ? carried[AddrSegmentW] : plain[AddrSegmentW];
    end
    return sum;
  endfunction

endpackage
