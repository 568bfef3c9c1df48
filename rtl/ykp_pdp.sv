module ykp_pdp
  import ykp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // point pairs n and n + M/2 from the IFFT
    input logic pt_valid,
    input logic pt_first,
    input logic pt_last,
    input logic pt_parity,
    input logic [WordAddrW-1:0] pt_addr,
    input pdp_t [1:0] pt_point,

    // transform contexts, indexed by parity
    input cell_t [1:0] ctx_cell,
    input logic  [1:0] ctx_buf,
    input logic  [1:0] ctx_write_only,
    input logic  [1:0] ctx_sum,
    input logic  [1:0] ctx_killed,

    // combine finished
    output logic cmp_valid,
    output logic cmp_parity,
    output logic [PdpSumW-1:0] cmp_total,

    // detector reads
    ykp_pdp_rd_if.pdp pdp_rd
);

  localparam int unsigned Buffers = NumCells * NumPdpBufs;
  localparam int unsigned RamDepth = 512;
  localparam int unsigned ReadLat = PdpRdLat;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic parity;
    logic [WordAddrW-1:0] addr;
  } tag_t;

  // read the old points unless the item is the first of its root
  tag_t in_tag;
  logic cmb_read;
  logic [1:0] cmb_target;

  assign in_tag = '{
          valid: pt_valid,
          first: pt_first,
          last: pt_last,
          parity: pt_parity,
          addr: pt_addr
      };
  assign cmb_read = pt_valid && !ctx_write_only[pt_parity] && !ctx_killed[pt_parity];
  assign cmb_target = {ctx_cell[pt_parity], ctx_buf[pt_parity]};

  // wait for the read data
  tag_t [ReadLat-1:0] tag_q;
  pdp_t [ReadLat-1:0][1:0] point_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tag_q <= '0;
    else tag_q <= {tag_q[ReadLat-2:0], in_tag};
  end

  always_ff @(posedge clk) begin
    point_q <= {point_q[ReadLat-2:0], pt_point};
  end

  // the target and mode of the read travel with it, so the adder selects from registers
  logic [ReadLat-1:0][1:0] target_q;
  logic [ReadLat-1:0] write_only_q;

  always_ff @(posedge clk) begin
    target_q <= {target_q[ReadLat-2:0], cmb_target};
    write_only_q <= {write_only_q[ReadLat-2:0], ctx_write_only[pt_parity]};
  end

  // the old points of the selected buffer are registered before the add
  logic [1:0] add_target;
  pdp_t [1:0] old_point;
  tag_t add_tag;
  logic add_write_only;
  pdp_t [1:0] add_old_q;
  pdp_t [1:0] add_point_q;

  assign add_target = target_q[ReadLat-1];

  always_ff @(posedge clk) begin
    if (!rst_n) add_tag <= '0;
    else add_tag <= tag_q[ReadLat-1];
  end

  always_ff @(posedge clk) begin
    add_write_only <= write_only_q[ReadLat-1];
    add_old_q <= old_point;
    add_point_q <= point_q[ReadLat-1];
  end

  // add with saturation, the low halves a cycle before the high halves
  localparam int unsigned SplitW = PdpW / 2;

  tag_t half_tag;
  logic [1:0][SplitW:0] low_sum_q;
  logic [1:0][PdpW-SplitW-1:0] high_point_q;
  logic [1:0][PdpW-SplitW-1:0] high_old_q;
  pdp_t [1:0] new_point;

  always_ff @(posedge clk) begin
    if (!rst_n) half_tag <= '0;
    else half_tag <= add_tag;
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      low_sum_q[h] <= {1'b0, add_point_q[h][SplitW-1:0]} +
          (add_write_only ? '0 : {1'b0, add_old_q[h][SplitW-1:0]});
      high_point_q[h] <= add_point_q[h][PdpW-1:SplitW];
      high_old_q[h] <= add_write_only ? '0 : add_old_q[h][PdpW-1:SplitW];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic [PdpW-SplitW:0] high;
      high = {1'b0, high_point_q[h]} + {1'b0, high_old_q[h]} + (PdpW - SplitW + 1)'(low_sum_q[h][SplitW]);
      new_point[h] = high[PdpW-SplitW] ? {PdpW{1'b1}} : {high[PdpW-SplitW-1:0], low_sum_q[h][SplitW-1:0]};
    end
  end

  tag_t wr_tag_q;
  pdp_t [1:0] wr_point_q;

  always_ff @(posedge clk) begin
    if (!rst_n) wr_tag_q <= '0;
    else wr_tag_q <= half_tag;
  end

  always_ff @(posedge clk) begin
    wr_point_q <= new_point;
  end

  // write, and sum the points of the root's last item over two stages
  logic wr_en;
  logic [1:0] wr_target;
  tag_t pair_tag_q;

  assign wr_en = wr_tag_q.valid && !ctx_killed[wr_tag_q.parity];
  assign wr_target = {ctx_cell[wr_tag_q.parity], ctx_buf[wr_tag_q.parity]};

  always_ff @(posedge clk) begin
    if (!rst_n) pair_tag_q <= '0;
    else pair_tag_q <= wr_tag_q;
  end

  // the low half of the total takes the low half of the pair, and the carries join the high
  // half a cycle later
  localparam int unsigned SumLowW = PdpSumW / 2;
  localparam int unsigned SumHighW = PdpSumW - SumLowW;
  localparam int unsigned PointHighW = PdpW - SumLowW;

  logic [SumLowW:0] pair_low_q;
  logic [1:0][PointHighW-1:0] pair_parts_q;

  always_ff @(posedge clk) begin
    pair_low_q <= {1'b0, wr_point_q[0][SumLowW-1:0]} + {1'b0, wr_point_q[1][SumLowW-1:0]};
    pair_parts_q[0] <= wr_point_q[0][PdpW-1:SumLowW];
    pair_parts_q[1] <= wr_point_q[1][PdpW-1:SumLowW];
  end

  logic sum_en;
  logic [SumLowW:0] low_next;
  logic [SumLowW-1:0] sum_low_q;
  logic carry_q;
  logic high_en_q;
  logic high_first_q;
  logic high_last_q;
  logic high_parity_q;
  logic [PdpW-SumLowW:0] pair_high_q;
  logic [SumHighW-1:0] sum_high_q;
  logic [SumLowW-1:0] total_low_q;

  assign sum_en = pair_tag_q.valid && ctx_sum[pair_tag_q.parity];
  assign low_next = {1'b0, pair_tag_q.first ? SumLowW'(0) : sum_low_q} +
      (SumLowW + 1)'(pair_low_q[SumLowW-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_en_q <= 1'b0;
      high_last_q <= 1'b0;
      high_parity_q <= 1'b0;
      cmp_valid <= 1'b0;
      cmp_parity <= 1'b0;
    end else begin
      high_en_q <= sum_en;
      high_last_q <= pair_tag_q.valid && pair_tag_q.last;
      high_parity_q <= pair_tag_q.parity;
      cmp_valid <= high_last_q;
      cmp_parity <= high_parity_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_en) begin
      sum_low_q <= low_next[SumLowW-1:0];
      carry_q   <= low_next[SumLowW];
    end
    high_first_q <= pair_tag_q.first;
    pair_high_q <= (PointHighW + 1)'(pair_parts_q[0]) + (PointHighW + 1)'(pair_parts_q[1]) +
        (PointHighW + 1)'(pair_low_q[SumLowW]);
    if (high_en_q) begin
      sum_high_q <= (high_first_q ? '0 : sum_high_q) + SumHighW'(pair_high_q) + SumHighW'(carry_q);
    end
    total_low_q <= sum_low_q;
  end

  assign cmp_total = {sum_high_q, total_low_q};

  logic unused_pair_addr;
  assign unused_pair_addr = ^pair_tag_q.addr;

  // buffers: index {cell, buffer}, low points and high points
  logic [1:0] det_target;
  logic [ReadLat-1:0][1:0] det_target_q;
  pdp_t [Buffers-1:0][1:0] ram_data;

  assign det_target = {pdp_rd.cell_id, pdp_rd.buffer};

  always_ff @(posedge clk) begin
    if (!rst_n) det_target_q <= '0;
    else det_target_q <= {det_target_q[ReadLat-2:0], det_target};
  end

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    logic cmb_hit;
    logic det_hit;
    logic wr_hit;

    assign cmb_hit = cmb_read && cmb_target == 2'(b);
    assign det_hit = pdp_rd.en && det_target == 2'(b);
    assign wr_hit  = wr_en && wr_target == 2'(b);

    for (genvar h = 0; h < 2; h++) begin : g_half
      ykp_ram_2p #(
          .Depth(RamDepth),
          .Width(PdpW)
      ) u_ram (
          .clk(clk),
          .wr_en(wr_hit),
          .wr_addr(wr_tag_q.addr),
          .wr_data(wr_point_q[h]),
          .rd_en(cmb_hit | det_hit),
          .rd_addr(cmb_hit ? pt_addr : pdp_rd.addr),
          .rd_data(ram_data[b][h])
      );
    end
  end

  assign old_point = ram_data[add_target];
  assign pdp_rd.rdata = ram_data[det_target_q[ReadLat-1]];

endmodule
