module ykp_fft_delay #(
    parameter int unsigned Delay = 4,
    parameter int unsigned Width = 32
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  localparam int unsigned PtrW = (Delay > 1) ? $clog2(Delay) : 1;
  localparam bit UseRam = (Delay * Width > 4096);

  if (Delay == 1) begin : g_reg
    always_ff @(posedge clk) begin
      if (active) out_data <= in_data;
    end

    logic unused_rst;
    assign unused_rst = rst_n;

  end else if (UseRam) begin : g_ram
    // the input is registered before the write, and the read runs three
    // entries ahead of the write pointer to cover the two-cycle read latency;
    // the pointer runs on while the macro is idle
    logic [ PtrW-1:0] wr_ptr_q;
    logic [Width-1:0] in_q;

    always_ff @(posedge clk) begin
      if (!rst_n) wr_ptr_q <= '0;
      else wr_ptr_q <= wr_ptr_q + 1'b1;
    end

    always_ff @(posedge clk) in_q <= in_data;

    ykp_ram_2p #(
        .Depth(Delay),
        .Width(Width)
    ) u_ram (
        .clk(clk),
        .wr_en(active),
        .wr_addr(wr_ptr_q),
        .wr_data(in_q),
        .rd_en(active),
        .rd_addr(wr_ptr_q + PtrW'(3)),
        .rd_data(out_data)
    );

  end else if (Delay > 2) begin : g_staged
    // the input is registered so that the fan-out to every entry does not
    // follow the butterfly, and the read runs two entries ahead to make up
    // for it. a one-hot position selects the entries, because synthesis
    // shares equal binary pointers between delay lines and their decode then
    // fans out to all of them
    logic [Width-1:0] entry_q  [Delay];
    logic [Delay-1:0] slot_q;
    logic [Width-1:0] in_q;
    logic             active_q;
    logic [Width-1:0] read;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_q   <= Delay'(1);
        active_q <= 1'b0;
      end else begin
        slot_q   <= {slot_q[Delay-2:0], slot_q[Delay-1]};
        active_q <= active;
      end
    end

    always_comb begin
      read = '0;
      for (int k = 0; k < Delay; k++) begin
        if (slot_q[(k+Delay-2)%Delay]) read = read | entry_q[k];
      end
    end

    always_ff @(posedge clk) begin
      in_q <= in_data;
      for (int k = 0; k < Delay; k++) begin
        if (active_q && slot_q[k]) entry_q[k] <= in_q;
      end
      out_data <= read;
    end

  end else begin : g_flops
    logic [Width-1:0] entry_q[Delay];
    logic [ PtrW-1:0] ptr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) ptr_q <= '0;
      else ptr_q <= ptr_q + 1'b1;
    end

    always_ff @(posedge clk) begin
      if (active) entry_q[ptr_q] <= in_data;
      out_data <= entry_q[ptr_q+1'b1];
    end
  end

endmodule
