module ykp_ul_wr_out
  import ykp_ul_pkg::*;
#(
    parameter int unsigned Beats = 64,
    parameter int unsigned BurstDepth = 16,
    localparam int unsigned PtrW = $clog2(Beats)
) (
    input logic clk,
    input logic rst_n,

    input logic [NumCells-1:0] abort,

    ykp_ul_out_if.wr out,

    // head piece of the oldest whole burst
    output logic head_valid,
    output cell_t head_cell,
    output addr_t head_addr,
    output logic [3:0] head_beats,
    output logic [PtrW-1:0] head_start,
    output logic head_item_last,
    output logic [3:0] head_rest,
    input logic head_take,
    input logic head_drop,

    // beats read out or skipped, in order
    input logic free_valid,
    input logic [3:0] free_beats,

    input logic ram_rd_en,
    input logic [PtrW-1:0] ram_rd_addr,
    output beat_t ram_rd_data,

    output logic [NumCells-1:0] busy
);

  localparam int unsigned LevelW = $clog2(Beats + 1);
  localparam int unsigned BurstCountW = $clog2(BurstDepth + 1);
  localparam int unsigned PageBeatsW = 9;

  typedef struct packed {
    cell_t cell_id;
    addr_t addr;
    logic [PtrW-1:0] start;
    logic [3:0] beats;
    logic item_last;
  } burst_t;

  // collection of the burst in progress
  logic coll_valid_q;
  burst_t coll_q;
  logic [PtrW-1:0] tail_q;
  logic [LevelW-1:0] used_q;
  logic burst_full;
  logic accept;
  logic keep;
  logic roll;
  logic [PtrW-1:0] tail_base;
  logic burst_push;
  burst_t burst_in;

  assign out.ready = abort[out.cell_id] || (used_q != LevelW'(Beats) && !burst_full);
  assign accept = out.valid && out.ready;
  assign keep = accept && !abort[out.cell_id];
  assign roll = coll_valid_q && abort[coll_q.cell_id];
  assign tail_base = roll ? coll_q.start : tail_q;
  assign burst_push = keep && out.last;

  always_comb begin
    burst_in = coll_q;
    if (out.first || !coll_valid_q || roll) begin
      burst_in.cell_id = out.cell_id;
      burst_in.addr = out.addr;
      burst_in.start = tail_base;
      burst_in.beats = 4'd1;
    end else begin
      burst_in.beats = coll_q.beats + 4'd1;
    end
    burst_in.item_last = out.item_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coll_valid_q <= 1'b0;
      coll_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (keep) begin
        coll_valid_q <= !out.last;
        coll_q <= burst_in;
        tail_q <= tail_base + PtrW'(1);
      end else if (roll) begin
        coll_valid_q <= 1'b0;
        tail_q <= tail_base;
      end
      used_q <= used_q + LevelW'(keep) - (roll ? LevelW'(coll_q.beats) : '0)
          - (free_valid ? LevelW'(free_beats) : '0);
    end
  end

  ykp_ram_2p #(
      .Depth(Beats),
      .Width(AxiDataW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (keep),
      .wr_addr(tail_base),
      .wr_data(out.data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // whole bursts, each cut in at most two pieces at a page boundary
  burst_t head;
  logic burst_empty;
  logic burst_pop;
  logic split_q;
  logic [PageBeatsW-1:0] page_room;
  logic whole;
  logic [3:0] first_beats;

  ykp_fe_fifo #(
      .Width($bits(burst_t)),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (burst_push),
      .push_data(burst_in),
      .pop      (burst_pop),
      .pop_data (head),
      .empty    (burst_empty),
      .full     (burst_full)
  );

  assign page_room = PageBeatsW'(PageBytes / AxiStrbW) - PageBeatsW'(head.addr[11:4]);
  assign whole = PageBeatsW'(head.beats) <= page_room;
  assign first_beats = whole ? head.beats : page_room[3:0];

  assign head_valid = !burst_empty;
  assign head_cell = head.cell_id;
  // the second piece of a split burst starts at the page boundary
  assign head_addr = split_q ? {head.addr[AxiAddrW-1:12] + 1'b1, 8'd0, head.addr[3:0]} : head.addr;
  assign head_beats = split_q ? head.beats - first_beats : first_beats;
  assign head_start = split_q ? head.start + PtrW'(first_beats) : head.start;
  assign head_item_last = head.item_last && (split_q || whole);
  assign head_rest = split_q ? head.beats - first_beats : head.beats;
  assign burst_pop = head_drop || (head_take && (split_q || whole));

  always_ff @(posedge clk) begin
    if (!rst_n) split_q <= 1'b0;
    else if (burst_pop) split_q <= 1'b0;
    else if (head_take) split_q <= 1'b1;
  end

  // work held per cell
  logic [NumCells-1:0][BurstCountW-1:0] cell_bursts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_bursts_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        cell_bursts_q[c] <= cell_bursts_q[c]
            + BurstCountW'(burst_push && burst_in.cell_id == cell_t'(c))
            - BurstCountW'(burst_pop && head.cell_id == cell_t'(c));
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign busy[c] = cell_bursts_q[c] != '0 || (coll_valid_q && coll_q.cell_id == cell_t'(c));
  end

endmodule
