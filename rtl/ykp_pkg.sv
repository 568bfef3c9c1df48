package ykp_pkg;

  // block size
  localparam int unsigned NumCells = 2;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned NumAntennas = 4;
  localparam int unsigned NumHalves = 4;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumSlots = 4;
  localparam int unsigned NumPdpBufs = 2;
  localparam int unsigned MaxRoots = 64;

  localparam int unsigned CellW = 1;
  localparam int unsigned AntW = 2;
  localparam int unsigned HalfW = 2;
  localparam int unsigned SlotW = 2;
  localparam int unsigned RootPosW = 6;
  localparam int unsigned RootCountW = 7;

  // sequence sizes
  localparam int unsigned NzcLong = 839;
  localparam int unsigned NzcShort = 139;
  localparam int unsigned FftLong = 1024;
  localparam int unsigned FftShort = 256;
  localparam int unsigned NzcW = 10;
  localparam int unsigned PointW = 10;
  localparam int unsigned WordAddrW = 9;
  localparam int unsigned BankAddrW = 10;

  // number formats
  localparam int unsigned SampleW = 16;
  localparam int unsigned CplxW = 2 * SampleW;
  localparam int unsigned WordW = 2 * CplxW;
  localparam int unsigned ExpW = 6;
  localparam int unsigned PdpW = 32;
  localparam int unsigned PdpSumW = PdpW + PointW;
  localparam int unsigned PhaseW = 32;
  localparam int unsigned SubframeW = 16;

  // bus widths
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 1;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned TuserW = 4;

  // descriptor and record layout
  localparam int unsigned DescBeats = 18;
  localparam int unsigned DescHeaderBeats = 2;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned RecordBeats = 4;
  localparam int unsigned RingIdxW = 16;
  localparam int unsigned RingLog2W = 4;
  localparam int unsigned RingLog2Max = 12;

  // configuration widths
  localparam int unsigned OffsetW = 20;
  localparam int unsigned CpLenW = 16;
  localparam int unsigned BudgetW = 20;
  localparam int unsigned WeightW = 4;
  localparam int unsigned FactorW = 16;
  localparam int unsigned ThreshBW = 32;
  localparam int unsigned TagW = 8;
  localparam int unsigned TaW = 16;
  localparam int unsigned SeqW = 16;
  localparam int unsigned CountW = 16;
  localparam int unsigned GuardW = 2;
  localparam int unsigned EnergyLenW = 6;

  typedef logic [CellW-1:0] cell_t;
  typedef logic [AntW-1:0] ant_t;
  typedef logic [HalfW-1:0] half_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [NzcW-1:0] root_t;
  typedef logic [RootPosW-1:0] root_pos_t;
  typedef logic signed [ExpW-1:0] exp_t;
  typedef logic [PdpW-1:0] pdp_t;
  typedef logic [SubframeW-1:0] subframe_t;

  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } cplx_t;

  // ownership of one capture half
  typedef enum logic [1:0] {
    HalfFree      = 2'd0,
    HalfCapture   = 2'd1,
    HalfTransform = 2'd2,
    HalfCorrelate = 2'd3
  } half_state_e;

  // configuration of one occasion, held in a descriptor slot
  typedef struct packed {
    logic [TagW-1:0] tag;
    subframe_t start_subframe;
    logic [OffsetW-1:0] sample_offset;
    logic [CpLenW-1:0] cp_length;
    logic [PhaseW-1:0] freq_shift;
    logic short_seq;
    logic two_reps;
    logic [NzcW-1:0] ncs;
    logic [RootCountW-1:0] root_count;
    logic [FactorW-1:0] thresh_a;
    logic [ThreshBW-1:0] thresh_b;
    logic [FactorW-1:0] sidelobe;
    logic [FactorW-1:0] pre_thresh;
    logic [BudgetW-1:0] budget;
    logic [GuardW-1:0] guard;
  } occ_cfg_t;

  // capture outcome reported by the front end
  typedef enum logic [2:0] {
    CapDone       = 3'd0,
    CapIncomplete = 3'd1,
    CapOverrun    = 3'd2,
    CapReclaim    = 3'd3,
    CapAborted    = 3'd4
  } cap_evt_e;

  // handed: repetitions whose transform job was queued before the capture ended
  typedef struct packed {
    cell_t cell_id;
    slot_t slot;
    cap_evt_e kind;
    half_t half;
    logic [1:0] handed;
  } cap_evt_t;

  // one forward transform job
  typedef struct packed {
    cell_t cell_id;
    slot_t slot;
    half_t half;
    logic rep;
    logic short_seq;
    logic [NumAntennas-1:0][SampleW-1:0] peak;
    logic [NumAntennas-1:0][EnergyLenW-1:0] energy_len;
  } fft_job_t;

  typedef struct packed {
    cell_t cell_id;
    slot_t slot;
    half_t half;
    logic rep;
    logic [NumAntennas-1:0][ExpW-1:0] exponent;
  } fft_done_t;

  // summary status
  typedef enum logic [2:0] {
    StatusOk         = 3'd0,
    StatusExpired    = 3'd1,
    StatusAborted    = 3'd2,
    StatusIncomplete = 3'd3,
    StatusOverrun    = 3'd4
  } occ_status_e;

  // scheduler to correlator
  typedef enum logic {
    ItemIfft = 1'b0,
    ItemEnd  = 1'b1
  } item_kind_e;

  typedef struct packed {
    item_kind_e kind;
    cell_t cell_id;
    slot_t slot;
    root_pos_t root_pos;
    root_t root;
    ant_t antenna;
    logic rep;
    half_t half;
    logic short_seq;
    logic [ExpW-1:0] align_shift;
    exp_t root_exp;
    logic pdp_buf;
    logic first;
    logic last;
    occ_status_e status;
  } item_t;

  // correlator to detector
  typedef struct packed {
    item_kind_e kind;
    cell_t cell_id;
    slot_t slot;
    root_pos_t root_pos;
    root_t root;
    logic short_seq;
    logic pdp_buf;
    exp_t root_exp;
    logic [PdpSumW-1:0] total;
    occ_status_e status;
  } pdp_done_t;

  // records
  typedef enum logic [7:0] {
    RecDetection = 8'd1,
    RecSummary   = 8'd2,
    RecDescError = 8'd3
  } rec_type_e;

  typedef enum logic [7:0] {
    DescErrField = 8'd1,
    DescErrLate  = 8'd2
  } desc_err_e;

  typedef struct packed {
    rec_type_e rec_type;
    logic [TagW-1:0] tag;
    subframe_t subframe;
    logic [2:0][AxiDataW-1:0] payload;
  } record_t;

  // interrupt status bits
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqDescError = 1;
  localparam int unsigned IrqDescAxiError = 2;
  localparam int unsigned IrqRptAxiError = 3;
  localparam int unsigned IrqOverflow = 4;
  localparam int unsigned IrqOverrun = 5;
  localparam int unsigned IrqAbortDone = 6;
  localparam int unsigned IrqStreamError = 7;
  localparam int unsigned IrqW = 8;

  // fixed read latencies, in cycles from the request
  localparam int unsigned SmemRdLat = 2;
  localparam int unsigned PdpRdLat = 2;
  localparam int unsigned RootGenLat = 8;

  // cost of one item in 1/4 quanta
  localparam int unsigned CostLong = 4;
  localparam int unsigned CostShort = 1;

endpackage
