module ykp_ul_rd_buf
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Beats = ReturnBeats,
    parameter int unsigned PieceDepth = 32,
    localparam int unsigned CreditW = $clog2(Beats + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NumCells-1:0] abort,

    // pieces as they are issued
    input logic piece_push,
    input cell_t piece_cell,
    input logic piece_data,
    input logic [1:0] piece_pass,
    input logic piece_pass_last,
    input logic piece_item_last,
    input logic [5:0] piece_beats,
    output logic [CreditW-1:0] credit,
    output logic piece_room,

    // grid read data in order
    input logic  r_valid,
    input beat_t r_data,
    input logic  r_error,
    input logic  r_last,

    ykp_ul_beat_if.src  dmrs,
    ykp_ul_beat_if.src  data,
    ykp_ul_rdstat_if.rd rdstat,

    output logic [NumCells-1:0] busy
);

  localparam int unsigned PtrW = $clog2(Beats);
  localparam int unsigned PiecePtrW = $clog2(PieceDepth);
  localparam int unsigned PieceCountW = $clog2(PieceDepth + 1);
  localparam int unsigned SkidDepth = 4;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned FlowW = 4;
  localparam int unsigned StatDepth = 2;
  localparam int unsigned StatCountW = $clog2(StatDepth + 1);

  typedef struct packed {
    cell_t cell_id;
    logic data;
    logic [1:0] pass;
    logic pass_last;
    logic item_last;
    logic [5:0] beats;
  } piece_t;

  typedef struct packed {
    cell_t cell_id;
    logic data;
    logic [1:0] pass;
    logic last;
    logic item_last;
    logic error;
  } side_t;

  typedef struct packed {
    side_t side;
    beat_t beat;
  } slot_t;

  typedef struct packed {
    cell_t cell_id;
    logic  error;
  } stat_t;

  // piece list: issue, arrival and read-out pointers
  piece_t piece_q[PieceDepth];
  logic [PieceDepth-1:0] piece_error_q;
  logic [PiecePtrW-1:0] push_ptr_q;
  logic [PiecePtrW-1:0] arrive_ptr_q;
  logic [PiecePtrW-1:0] head_ptr_q;
  logic [PieceCountW-1:0] piece_count_q;
  piece_t piece_in;
  piece_t head;
  logic head_error;
  logic head_pop;

  assign piece_in.cell_id = piece_cell;
  assign piece_in.data = piece_data;
  assign piece_in.pass = piece_pass;
  assign piece_in.pass_last = piece_pass_last;
  assign piece_in.item_last = piece_item_last;
  assign piece_in.beats = piece_beats;
  assign head = piece_q[head_ptr_q];
  assign head_error = piece_error_q[head_ptr_q];
  assign piece_room = piece_count_q != PieceCountW'(PieceDepth);

  always_ff @(posedge clk) begin
    if (piece_push) begin
      piece_q[push_ptr_q] <= piece_in;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_error_q <= '0;
      push_ptr_q <= '0;
      arrive_ptr_q <= '0;
      head_ptr_q <= '0;
      piece_count_q <= '0;
    end else begin
      if (piece_push) begin
        piece_error_q[push_ptr_q] <= 1'b0;
        push_ptr_q <= push_ptr_q + PiecePtrW'(1);
      end
      if (r_valid) begin
        if (r_error) piece_error_q[arrive_ptr_q] <= 1'b1;
        if (r_last) arrive_ptr_q <= arrive_ptr_q + PiecePtrW'(1);
      end
      if (head_pop) head_ptr_q <= head_ptr_q + PiecePtrW'(1);
      piece_count_q <= piece_count_q + PieceCountW'(piece_push) - PieceCountW'(head_pop);
    end
  end

  // beat store
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CreditW-1:0] arrived_q;
  logic [CreditW-1:0] credit_q;
  logic [5:0] beat_idx_q;
  logic take_beat;
  logic take_last;
  logic discard;
  logic ram_read;
  beat_t ram_data;
  logic [1:0] freed;

  ykp_ram_2p #(
      .Depth(Beats),
      .Width(AxiDataW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (r_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(r_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_data)
  );

  // read-out of the head piece, discarding beats of an aborted cell_id
  logic [SkidCountW-1:0] skid_used_q;
  logic skid_pop;
  logic [NumCells-1:0] item_error_q;

  assign discard   = abort[head.cell_id];
  assign take_beat = arrived_q != '0 && (discard || skid_used_q < SkidCountW'(SkidDepth));
  assign ram_read  = take_beat && !discard;
  assign take_last = beat_idx_q == head.beats - 6'd1;
  assign head_pop  = take_beat && take_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      arrived_q <= '0;
      beat_idx_q <= '0;
      skid_used_q <= '0;
    end else begin
      if (r_valid) wr_ptr_q <= wr_ptr_q + PtrW'(1);
      if (take_beat) begin
        rd_ptr_q   <= rd_ptr_q + PtrW'(1);
        beat_idx_q <= take_last ? '0 : beat_idx_q + 6'd1;
      end
      arrived_q   <= arrived_q + CreditW'(r_valid) - CreditW'(take_beat);
      skid_used_q <= skid_used_q + SkidCountW'(ram_read) - SkidCountW'(skid_pop);
    end
  end

  // read errors gathered per item, reported with its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_error_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (abort[c]) begin
          item_error_q[c] <= 1'b0;
        end else if (head_pop && head.cell_id == cell_t'(c)) begin
          item_error_q[c] <= head.item_last ? 1'b0 : (item_error_q[c] || head_error);
        end
      end
    end
  end

  // side data follows the two-cycle RAM read
  logic [1:0] stage_valid_q;
  side_t [1:0] stage_side_q;
  side_t read_side;

  always_comb begin
    read_side.cell_id = head.cell_id;
    read_side.data = head.data;
    read_side.pass = head.pass;
    read_side.last = head.pass_last && take_last;
    read_side.item_last = head.item_last && take_last;
    read_side.error = item_error_q[head.cell_id] || head_error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_side_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[0], ram_read};
      stage_side_q  <= {stage_side_q[0], read_side};
    end
  end

  // skid and output register
  slot_t skid_in;
  slot_t skid_head;
  logic  skid_empty;
  logic  skid_full;
  logic  out_valid_q;
  slot_t out_q;
  logic  out_leave;
  logic  out_take;
  logic  out_discard;
  logic  stat_room;
  logic  stat_push;

  ykp_fe_fifo #(
      .Width($bits(slot_t)),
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

  assign skid_in.side = stage_side_q[1];
  assign skid_in.beat = ram_data;

  assign out_discard = out_valid_q && abort[out_q.side.cell_id];
  assign out_take = out_valid_q && (out_q.side.data ?
      (data.ready && (!out_q.side.item_last || stat_room)) : dmrs.ready);
  assign out_leave = out_discard || out_take;
  assign skid_pop = !skid_empty && (!out_valid_q || out_leave);
  assign stat_push = out_take && !out_discard && out_q.side.data && out_q.side.item_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (skid_pop) begin
      out_valid_q <= 1'b1;
      out_q <= skid_head;
    end else if (out_leave) begin
      out_valid_q <= 1'b0;
    end
  end

  assign dmrs.valid = out_valid_q && !out_q.side.data;
  assign dmrs.data = out_q.beat;
  assign dmrs.pass = out_q.side.pass;
  assign dmrs.last = out_q.side.last;
  assign dmrs.cell_id = out_q.side.cell_id;

  assign data.valid = out_valid_q && out_q.side.data && (!out_q.side.item_last || stat_room);
  assign data.data = out_q.beat;
  assign data.pass = 2'd0;
  assign data.last = out_q.side.last;
  assign data.cell_id = out_q.side.cell_id;

  // credits go back as beats leave
  assign freed = 2'(ram_read != take_beat) + 2'(out_leave);
  assign credit = credit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= CreditW'(Beats);
    end else begin
      credit_q <= credit_q - (piece_push ? CreditW'(piece_beats) : '0) + CreditW'(freed);
    end
  end

  // read status per item
  stat_t stat_in;
  stat_t stat_head;
  logic  stat_empty;
  logic  stat_full;
  logic  stat_pop;
  logic  stat_discard;

  ykp_fe_fifo #(
      .Width($bits(stat_t)),
      .Depth(StatDepth)
  ) u_stat (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (stat_push),
      .push_data(stat_in),
      .pop      (stat_pop),
      .pop_data (stat_head),
      .empty    (stat_empty),
      .full     (stat_full)
  );

  assign stat_in.cell_id = out_q.side.cell_id;
  assign stat_in.error = out_q.side.error;
  assign stat_room = !stat_full;
  assign stat_discard = !stat_empty && abort[stat_head.cell_id];
  assign stat_pop = stat_discard || (!stat_empty && rdstat.ready);

  assign rdstat.valid = !stat_empty;
  assign rdstat.cell_id = stat_head.cell_id;
  assign rdstat.error = stat_head.error;

  // work held per cell_id
  logic [NumCells-1:0][PieceCountW-1:0] cell_pieces_q;
  logic [NumCells-1:0][FlowW-1:0] cell_flow_q;
  logic [NumCells-1:0][StatCountW-1:0] cell_stats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_pieces_q <= '0;
      cell_flow_q   <= '0;
      cell_stats_q  <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        cell_pieces_q[c] <= cell_pieces_q[c]
            + PieceCountW'(piece_push && piece_cell == cell_t'(c))
            - PieceCountW'(head_pop && head.cell_id == cell_t'(c));
        cell_flow_q[c] <= cell_flow_q[c]
            + FlowW'(ram_read && head.cell_id == cell_t'(c))
            - FlowW'(out_leave && out_q.side.cell_id == cell_t'(c));
        cell_stats_q[c] <= cell_stats_q[c]
            + StatCountW'(stat_push && out_q.side.cell_id == cell_t'(c))
            - StatCountW'(stat_pop && stat_head.cell_id == cell_t'(c));
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign busy[c] = cell_pieces_q[c] != '0 || cell_flow_q[c] != '0 || cell_stats_q[c] != '0;
  end

  logic unused_full;
  assign unused_full = skid_full;

endmodule
