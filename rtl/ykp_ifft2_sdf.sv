module ykp_ifft2_sdf #(
    parameter int unsigned DataW = 20,
    parameter int unsigned Delay = 256,
    parameter bit Rotate = 1'b0,
    parameter bit BypassShort = 1'b0,
    parameter bit ScaleLong = 1'b1,
    parameter bit ScaleShort = 1'b1,
    parameter bit EarlyControl = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [DataW-1:0] in_i,
    input logic signed [DataW-1:0] in_q,
    input logic early_valid,
    input logic early_first,
    input logic early_short,
    output logic next_valid,
    output logic next_first,
    output logic next_short,
    output logic out_valid,
    output logic out_first,
    output logic out_short,
    output logic signed [DataW-1:0] out_i,
    output logic signed [DataW-1:0] out_q
);

  localparam int unsigned PosW = 9;
  localparam int unsigned LogDelay = $clog2(Delay);
  localparam int unsigned TagW = 3;
  localparam int unsigned EntryW = TagW + 2 * DataW;
  localparam bit UseRam = Delay * EntryW > 4096;
  localparam int unsigned RamDepth = (Delay < 256) ? 256 : Delay;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned PtrW = (LogDelay > 0) ? LogDelay : 1;
  localparam int unsigned WideW = DataW + 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic short_seq;
  } tag_t;

  // stage input, the position select and the scaling; a turning stage registers its input and
  // turns v by +j there, so that its adders see no select ahead of them
  localparam int unsigned TurnBit = (LogDelay + 1 < PosW) ? LogDelay + 1 : PosW - 1;

  logic x_valid;
  logic x_first;
  logic x_short;
  logic signed [WideW-1:0] x_i;
  logic signed [WideW-1:0] x_q;
  logic second;
  logic scale;

  if (Rotate) begin : g_front
    logic [PosW-1:0] count_q;
    logic [PosW-1:0] pos;
    logic second_in;
    logic turn_in;
    logic x_valid_q;
    logic x_first_q;
    logic x_short_q;
    logic signed [WideW-1:0] x_i_q;
    logic signed [WideW-1:0] x_q_q;
    logic second_q;
    logic scale_q;

    assign pos = in_first ? '0 : count_q;
    assign second_in = in_valid && pos[LogDelay] && !(BypassShort && in_short);
    assign turn_in = second_in && pos[TurnBit];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q   <= '0;
        x_valid_q <= 1'b0;
        x_first_q <= 1'b0;
        second_q  <= 1'b0;
      end else begin
        if (in_valid) count_q <= pos + PosW'(1);
        x_valid_q <= in_valid;
        x_first_q <= in_valid & in_first;
        second_q  <= second_in;
      end
    end

    always_ff @(posedge clk) begin
      x_short_q <= in_short;
      scale_q <= in_short ? ScaleShort : ScaleLong;
      x_i_q <= turn_in ? -WideW'(in_q) : WideW'(in_i);
      x_q_q <= turn_in ? WideW'(in_i) : WideW'(in_q);
    end

    assign x_valid = x_valid_q;
    assign x_first = x_first_q;
    assign x_short = x_short_q;
    assign x_i = x_i_q;
    assign x_q = x_q_q;
    assign second = second_q;
    assign scale = scale_q;

    logic unused_early;
    assign unused_early = ^{early_valid, early_first, early_short};
  end else begin : g_direct
    assign x_valid = in_valid;
    assign x_first = in_first;
    assign x_short = in_short;
    assign x_i = WideW'(in_i);
    assign x_q = WideW'(in_q);

    if (EarlyControl) begin : g_early
      // the previous stage gives the tag of the next input a cycle ahead, so the position and
      // the butterfly select are registers rather than logic behind the input's first flag
      logic [PosW-1:0] pos_q;
      logic [PosW-1:0] next_pos;
      logic second_q;
      logic scale_q;

      assign next_pos = early_first ? '0 : (in_valid ? pos_q + PosW'(1) : pos_q);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pos_q <= '0;
          second_q <= 1'b0;
          scale_q <= ScaleLong;
        end else begin
          pos_q <= next_pos;
          second_q <= early_valid && next_pos[LogDelay] && !(BypassShort && early_short);
          scale_q <= early_short ? ScaleShort : ScaleLong;
        end
      end

      assign second = second_q;
      assign scale  = scale_q;
    end else begin : g_late
      logic [PosW-1:0] count_q;
      logic [PosW-1:0] pos;

      assign pos = in_first ? '0 : count_q;

      always_ff @(posedge clk) begin
        if (!rst_n) count_q <= '0;
        else if (in_valid) count_q <= pos + PosW'(1);
      end

      assign second = in_valid && pos[LogDelay] && !(BypassShort && in_short);
      assign scale  = in_short ? ScaleShort : ScaleLong;

      logic unused_early;
      assign unused_early = ^{early_valid, early_first, early_short};
    end
  end

  // feedback memory
  tag_t in_tag;
  tag_t fb_tag;
  logic signed [DataW-1:0] fb_i;
  logic signed [DataW-1:0] fb_q;
  tag_t wr_tag;
  logic signed [DataW-1:0] wr_i;
  logic signed [DataW-1:0] wr_q;

  assign in_tag = '{valid: x_valid, first: x_valid & x_first, short_seq: x_short};

  if (UseRam) begin : g_ram
    logic [PtrW-1:0] wr_ptr_q;
    logic [PtrW-1:0] rd_ptr;
    logic primed_q;
    logic [EntryW-1:0] rd_entry;
    tag_t rd_tag;

    // the read is issued two cycles ahead because of the wrapper latency
    assign rd_ptr = wr_ptr_q + PtrW'(2);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        primed_q <= 1'b0;
      end else begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
        if (wr_ptr_q == PtrW'(Delay - 1)) primed_q <= 1'b1;
      end
    end

    ykp_ram_2p #(
        .Depth(RamDepth),
        .Width(EntryW)
    ) u_ram (
        .clk(clk),
        .wr_en(1'b1),
        .wr_addr(RamAddrW'(wr_ptr_q)),
        .wr_data({wr_tag, wr_i, wr_q}),
        .rd_en(1'b1),
        .rd_addr(RamAddrW'(rd_ptr)),
        .rd_data(rd_entry)
    );

    // entries written before the first wrap after reset are not valid
    assign rd_tag = rd_entry[EntryW-1-:TagW];
    assign fb_tag = primed_q ? rd_tag : '0;
    assign fb_i   = rd_entry[2*DataW-1-:DataW];
    assign fb_q   = rd_entry[DataW-1:0];
  end else begin : g_flops
    tag_t [Delay-1:0] tag_q;
    logic [Delay-1:0][DataW-1:0] data_i_q;
    logic [Delay-1:0][DataW-1:0] data_q_q;

    if (Delay > 1) begin : g_shift
      always_ff @(posedge clk) begin
        if (!rst_n) tag_q <= '0;
        else tag_q <= {tag_q[Delay-2:0], wr_tag};
      end

      always_ff @(posedge clk) begin
        data_i_q <= {data_i_q[Delay-2:0], wr_i};
        data_q_q <= {data_q_q[Delay-2:0], wr_q};
      end
    end else begin : g_single
      always_ff @(posedge clk) begin
        if (!rst_n) tag_q <= '0;
        else tag_q <= wr_tag;
      end

      always_ff @(posedge clk) begin
        data_i_q <= wr_i;
        data_q_q <= wr_q;
      end
    end

    assign fb_tag = tag_q[Delay-1];
    assign fb_i   = $signed(data_i_q[Delay-1]);
    assign fb_q   = $signed(data_q_q[Delay-1]);
  end

  // butterfly
  typedef struct packed {
    logic signed [DataW-1:0] sum_i;
    logic signed [DataW-1:0] sum_q;
    logic signed [DataW-1:0] diff_i;
    logic signed [DataW-1:0] diff_q;
  } pair_t;

  // halving rounds half up; without it the stage relies on the headroom of the data width
  function automatic logic signed [DataW-1:0] shrink(input logic signed [WideW-1:0] value,
                                                     input logic halve);
    return halve ? DataW'((value + WideW'(1)) >>> 1) : DataW'(value);
  endfunction

  pair_t butterfly;

  assign butterfly.sum_i = shrink(WideW'(fb_i) + x_i, scale);
  assign butterfly.sum_q = shrink(WideW'(fb_q) + x_q, scale);
  assign butterfly.diff_i = shrink(WideW'(fb_i) - x_i, scale);
  assign butterfly.diff_q = shrink(WideW'(fb_q) - x_q, scale);

  assign wr_tag = in_tag;
  assign wr_i = second ? butterfly.diff_i : DataW'(x_i);
  assign wr_q = second ? butterfly.diff_q : DataW'(x_q);

  // output register
  tag_t out_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_tag_q <= '0;
    else out_tag_q <= fb_tag;
  end

  always_ff @(posedge clk) begin
    out_i <= second ? butterfly.sum_i : fb_i;
    out_q <= second ? butterfly.sum_q : fb_q;
  end

  assign next_valid = fb_tag.valid;
  assign next_first = fb_tag.first;
  assign next_short = fb_tag.short_seq;

  assign out_valid  = out_tag_q.valid;
  assign out_first  = out_tag_q.first;
  assign out_short  = out_tag_q.short_seq;

endmodule
