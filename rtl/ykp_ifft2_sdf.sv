module ykp_ifft2_sdf #(
    parameter int unsigned DataW = 20,
    parameter int unsigned Delay = 256,
    parameter bit Rotate = 1'b0,
    parameter bit BypassShort = 1'b0,
    parameter bit ScaleLong = 1'b1,
    parameter bit ScaleShort = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_short,
    input logic signed [DataW-1:0] in_i,
    input logic signed [DataW-1:0] in_q,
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

  // position in the transform
  logic [PosW-1:0] count_q;
  logic [PosW-1:0] pos;
  logic second;
  logic rotate;

  assign pos = in_first ? '0 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else if (in_valid) count_q <= pos + PosW'(1);
  end

  assign second = in_valid && pos[LogDelay] && !(BypassShort && in_short);

  if (Rotate) begin : g_rotate
    assign rotate = pos[LogDelay+1];
  end else begin : g_plain
    assign rotate = 1'b0;
  end

  // feedback memory
  tag_t in_tag;
  tag_t fb_tag;
  logic signed [DataW-1:0] fb_i;
  logic signed [DataW-1:0] fb_q;
  tag_t wr_tag;
  logic signed [DataW-1:0] wr_i;
  logic signed [DataW-1:0] wr_q;

  assign in_tag = '{valid: in_valid, first: in_valid & in_first, short_seq: in_short};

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

  // butterfly, with the input turned by +j in the lower half of a radix-2^2 pair
  logic scale;
  logic signed [WideW-1:0] sum_i;
  logic signed [WideW-1:0] sum_q;
  logic signed [WideW-1:0] diff_i;
  logic signed [WideW-1:0] diff_q;

  assign scale = in_short ? ScaleShort : ScaleLong;

  always_comb begin
    if (rotate) begin
      sum_i  = WideW'(fb_i) - WideW'(in_q);
      sum_q  = WideW'(fb_q) + WideW'(in_i);
      diff_i = WideW'(fb_i) + WideW'(in_q);
      diff_q = WideW'(fb_q) - WideW'(in_i);
    end else begin
      sum_i  = WideW'(fb_i) + WideW'(in_i);
      sum_q  = WideW'(fb_q) + WideW'(in_q);
      diff_i = WideW'(fb_i) - WideW'(in_i);
      diff_q = WideW'(fb_q) - WideW'(in_q);
    end
  end

  // halving rounds half up; without it the stage relies on the headroom of the data width
  function automatic logic signed [DataW-1:0] shrink(input logic signed [WideW-1:0] value,
                                                     input logic halve);
    return halve ? DataW'((value + WideW'(1)) >>> 1) : DataW'(value);
  endfunction

  assign wr_tag = in_tag;
  assign wr_i   = second ? shrink(diff_i, scale) : in_i;
  assign wr_q   = second ? shrink(diff_q, scale) : in_q;

  // output register
  tag_t out_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) out_tag_q <= '0;
    else out_tag_q <= fb_tag;
  end

  always_ff @(posedge clk) begin
    out_i <= second ? shrink(sum_i, scale) : fb_i;
    out_q <= second ? shrink(sum_q, scale) : fb_q;
  end

  assign out_valid = out_tag_q.valid;
  assign out_first = out_tag_q.first;
  assign out_short = out_tag_q.short_seq;

endmodule
