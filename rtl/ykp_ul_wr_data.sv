module ykp_ul_wr_data
  import ykp_ul_pkg::*;
#(
    parameter int unsigned OutBeats = 64,
    parameter int unsigned JobDepth = 4,
    parameter int unsigned RecPtrW = 6,
    localparam int unsigned PtrW = $clog2(OutBeats),
    localparam int unsigned StartW = PtrW > RecPtrW ? PtrW : RecPtrW
) (
    input logic clk,
    input logic rst_n,

    // one job per address issued, or per output burst skipped
    input logic job_push,
    input logic job_record,
    input cell_t job_cell,
    input logic [StartW-1:0] job_start,
    input logic [3:0] job_beats,
    input logic job_overflow,
    input logic job_skip,
    output logic job_room,

    output logic out_rd_en,
    output logic [PtrW-1:0] out_rd_addr,
    input beat_t out_rd_data,
    output logic free_valid,
    output logic [3:0] free_beats,

    output logic  [NumCells-1:0] rec_rd_en,
    output logic  [ RecPtrW-1:0] rec_rd_addr,
    input  beat_t [NumCells-1:0] rec_rd_data,

    output logic [AxiDataW-1:0] wdata,
    output logic [AxiStrbW-1:0] wstrb,
    output logic wlast,
    output logic wvalid,
    input logic wready,

    output logic idle
);

  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned OverflowBit = 24;

  typedef struct packed {
    logic record;
    cell_t cell_id;
    logic [StartW-1:0] start;
    logic [3:0] beats;
    logic overflow;
    logic skip;
  } job_t;

  typedef struct packed {
    logic  record;
    cell_t cell_id;
    logic  zero;
    logic  patch;
    logic  last;
  } side_t;

  typedef struct packed {
    beat_t beat;
    logic  last;
  } wbeat_t;

  job_t job_in;
  job_t job;
  logic job_empty;
  logic job_full;
  logic job_pop;

  assign job_in.record = job_record;
  assign job_in.cell_id = job_cell;
  assign job_in.start = job_start;
  assign job_in.beats = job_beats;
  assign job_in.overflow = job_overflow;
  assign job_in.skip = job_skip;
  assign job_room = !job_full;

  ykp_fe_fifo #(
      .Width($bits(job_t)),
      .Depth(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (job_push),
      .push_data(job_in),
      .pop      (job_pop),
      .pop_data (job),
      .empty    (job_empty),
      .full     (job_full)
  );

  // beat reads of the head job
  logic [3:0] beat_idx_q;
  logic [SkidCountW-1:0] skid_used_q;
  logic skid_pop;
  logic step;
  logic step_last;
  logic zero_beat;
  side_t read_side;

  assign step = !job_empty && !job.skip && skid_used_q < SkidCountW'(SkidDepth);
  assign step_last = beat_idx_q == job.beats - 4'd1;
  assign job_pop = (!job_empty && job.skip) || (step && step_last);
  assign zero_beat = job.record && beat_idx_q == 4'd3;

  assign out_rd_en = step && !job.record;
  assign out_rd_addr = PtrW'(job.start) + PtrW'(beat_idx_q);
  for (genvar c = 0; c < NumCells; c++) begin : g_rec_rd
    assign rec_rd_en[c] = step && job.record && !zero_beat && job.cell_id == cell_t'(c);
  end
  assign rec_rd_addr = RecPtrW'(job.start) + RecPtrW'(beat_idx_q);

  assign free_valid = (!job_empty && job.skip) || out_rd_en;
  assign free_beats = job.skip ? job.beats : 4'd1;

  assign read_side.record = job.record;
  assign read_side.cell_id = job.cell_id;
  assign read_side.zero = zero_beat;
  assign read_side.patch = job.record && job.overflow && beat_idx_q == 4'd0;
  assign read_side.last = step_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_idx_q  <= '0;
      skid_used_q <= '0;
    end else begin
      if (step) beat_idx_q <= step_last ? '0 : beat_idx_q + 4'd1;
      skid_used_q <= skid_used_q + SkidCountW'(step) - SkidCountW'(skid_pop);
    end
  end

  // side data follows the two-cycle RAM read
  logic  [1:0] stage_valid_q;
  side_t [1:0] stage_side_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_side_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], step};
      stage_side_q  <= {stage_side_q[0], read_side};
    end
  end

  wbeat_t skid_in;
  wbeat_t skid_head;
  logic   skid_empty;
  logic   skid_full;
  side_t  side;

  assign side = stage_side_q[1];

  always_comb begin
    skid_in.beat = side.record ? rec_rd_data[side.cell_id] : out_rd_data;
    if (side.zero) skid_in.beat = '0;
    if (side.patch) skid_in.beat[OverflowBit] = 1'b1;
    skid_in.last = side.last;
  end

  ykp_fe_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(SkidDepth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (stage_valid_q[1]),
      .push_data(skid_in),
      .pop      (skid_pop),
      .pop_data (skid_head),
      .empty    (skid_empty),
      .full     (skid_full)
  );

  // registered write data
  assign skid_pop = !skid_empty && (!wvalid || wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
      wdata  <= '0;
      wlast  <= 1'b0;
    end else if (skid_pop) begin
      wvalid <= 1'b1;
      wdata  <= skid_head.beat;
      wlast  <= skid_head.last;
    end else if (wready) begin
      wvalid <= 1'b0;
    end
  end

  assign wstrb = '1;
  assign idle  = job_empty && skid_used_q == '0 && !wvalid;

  logic unused_full;
  assign unused_full = skid_full;

endmodule
