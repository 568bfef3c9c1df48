module ykp_ul_ref
  import ykp_ul_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ykp_ul_item_if.refgen item,
    ykp_ul_ref_if.refgen refseq,
    ykp_ul_ctl_if.refgen ctl
);

  localparam int unsigned RecipW = 24;
  localparam int unsigned RecipBits = 29;
  localparam int unsigned IndexW = 12;
  localparam int unsigned TableW = 15;
  localparam int unsigned Stages = 6;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned ProductW = 37;
  localparam int unsigned FractionW = 16;

  typedef struct packed {
    logic [RbW-1:0] num_rb;
    logic [NzcW-1:0] root;
    logic [NzcW-1:0] nzc;
    logic [PhaseListLen-1:0][PhaseCodeW-1:0] phase_list;
  } ref_item_t;

  typedef struct packed {
    cell_t cell_id;
    logic last;
    logic zc;
    logic [PhaseCodeW-1:0] code;
  } side_t;

  // item queue
  ref_item_t push_item;
  ref_item_t head_item;
  logic head_valid;
  cell_t head_cell;
  logic queue_pop;
  logic [NumCells-1:0] queue_busy;

  assign push_item = '{
          num_rb: item.item.num_rb,
          root: item.item.root,
          nzc: item.item.nzc,
          phase_list: item.item.phase_list
      };

  ykp_ul_item_queue #(
      .Width($bits(ref_item_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .abort(ctl.abort),
      .push(item.fire),
      .push_cell(item.item.cell_id),
      .push_data(push_item),
      .push_ready(item.ref_ready),
      .pop(queue_pop),
      .head_valid(head_valid),
      .head_cell(head_cell),
      .head_data(head_item),
      .busy(queue_busy)
  );

  // reciprocal of the head item's nzc by restoring division of 2^28
  logic prep_run_q;
  logic prep_done_q;
  cell_t prep_cell_q;
  logic [4:0] prep_bit_q;
  logic [NzcW:0] prep_rem_q;
  logic [RecipW-1:0] prep_recip_q;
  logic [NzcW+1:0] prep_trial;
  logic prep_fits;
  logic head_zc;

  assign head_zc = head_item.num_rb >= RbW'(3);
  assign prep_trial = {prep_rem_q, prep_bit_q == 5'(RecipBits - 1)};
  assign prep_fits = prep_trial >= {2'b00, head_item.nzc};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_run_q  <= 1'b0;
      prep_done_q <= 1'b0;
    end else if (queue_pop || ctl.abort[prep_cell_q]) begin
      prep_run_q  <= 1'b0;
      prep_done_q <= 1'b0;
    end else if (prep_run_q) begin
      if (prep_bit_q == '0) begin
        prep_run_q  <= 1'b0;
        prep_done_q <= 1'b1;
      end
    end else if (head_valid && !prep_done_q) begin
      if (head_zc) prep_run_q <= 1'b1;
      else prep_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_cell_q <= '0;
    end else if (!prep_run_q && !prep_done_q && head_valid) begin
      prep_cell_q <= head_cell;
    end
  end

  always_ff @(posedge clk) begin
    if (!prep_run_q && !prep_done_q && head_valid) begin
      prep_bit_q   <= 5'(RecipBits - 1);
      prep_rem_q   <= '0;
      prep_recip_q <= '0;
    end else if (prep_run_q) begin
      prep_bit_q <= prep_bit_q - 1'b1;
      prep_rem_q <= prep_fits ? (NzcW + 1)'(prep_trial - {2'b00, head_item.nzc})
                              : prep_trial[NzcW:0];
      prep_recip_q <= {prep_recip_q[RecipW-2:0], prep_fits};
    end
  end

  // residue recursion over the cyclically extended index
  logic active_q;
  cell_t cell_q;
  logic zc_q;
  logic [ScW-1:0] last_k_q;
  logic [NzcW-1:0] nzc_q;
  logic [NzcW-1:0] root_q;
  logic [RecipW-1:0] recip_q;
  logic [PhaseListLen-1:0][PhaseCodeW-1:0] list_q;
  logic [1:0] pass_q;
  logic [ScW-1:0] k_q;
  logic [NzcW-1:0] m_q;
  logic [NzcW-1:0] p_q;
  logic [NzcW-1:0] s_q;

  logic [FifoCountW-1:0] fifo_count_q;
  logic [$clog2(Stages+1)-1:0] in_flight;
  logic credit;
  logic issue;
  logic pass_end;
  logic item_end;
  logic load;
  logic [Stages:1] side_valid_q;
  side_t [Stages:1] side_q;

  always_comb begin
    in_flight = '0;
    for (int s = 1; s <= Stages; s++) in_flight = in_flight + side_valid_q[s];
  end

  assign credit = (FifoCountW + 1)'(fifo_count_q) + (FifoCountW + 1)'(in_flight) <
      (FifoCountW + 1)'(FifoDepth);
  assign issue = active_q && credit && !ctl.abort[cell_q];
  assign pass_end = k_q == last_k_q;
  assign item_end = issue && pass_end && pass_q == 2'd2;
  assign load = head_valid && prep_done_q && (!active_q || item_end || ctl.abort[cell_q]);
  assign queue_pop = load;

  function automatic logic [NzcW-1:0] wrap(
      input logic [NzcW-1:0] left, input logic [NzcW-1:0] right, input logic [NzcW-1:0] modulus);
    logic [NzcW:0] sum;
    sum = {1'b0, left} + {1'b0, right};
    if (sum >= {1'b0, modulus}) sum = sum - {1'b0, modulus};
    return sum[NzcW-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (item_end || (active_q && ctl.abort[cell_q])) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cell_q <= head_cell;
      zc_q <= head_zc;
      last_k_q <= subcarriers(head_item.num_rb) - 1'b1;
      nzc_q <= head_item.nzc;
      root_q <= head_item.root;
      recip_q <= prep_recip_q;
      list_q <= head_item.phase_list;
      pass_q <= '0;
      k_q <= '0;
      m_q <= '0;
      p_q <= '0;
      s_q <= head_item.root;
    end else if (issue) begin
      if (pass_end) begin
        pass_q <= pass_q + 1'b1;
        k_q <= '0;
        m_q <= '0;
        p_q <= '0;
        s_q <= root_q;
      end else if (m_q == nzc_q - 1'b1) begin
        k_q <= k_q + 1'b1;
        m_q <= '0;
        p_q <= '0;
        s_q <= root_q;
      end else begin
        k_q <= k_q + 1'b1;
        m_q <= m_q + 1'b1;
        p_q <= wrap(p_q, s_q, nzc_q);
        s_q <= wrap(s_q, root_q, nzc_q);
      end
    end
  end

  // codes past the list belong to longer items, which do not use them
  logic [PhaseCodeW-1:0] phase_code;
  assign phase_code = (k_q < ScW'(PhaseListLen)) ? list_q[k_q[4:0]] : '0;

  // phase as a fraction of a turn
  logic signed [ProductW-1:0] product;

  ykp_fe_mult #(
      .AW(NzcW + 1),
      .BW(RecipW + 1),
      .Stages(3)
  ) u_mult (
      .clk(clk),
      .a($signed({1'b0, p_q})),
      .b($signed({1'b0, recip_q})),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Stages-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {
      side_q[Stages-1:1], side_t'{cell_id: cell_q, last: pass_end, zc: zc_q, code: phase_code}
    };
  end

  // table index
  logic [FractionW-1:0] fraction;
  logic [IndexW:0] rounded;
  logic [IndexW-1:0] index_q;

  // p times the reciprocal stays below 2^28
  logic unused_product;
  assign unused_product = ^{product[ProductW-1:FractionW+12], product[11:0]};
  assign fraction = product[FractionW+11:12];
  assign rounded = (IndexW + 1)'(({1'b0, fraction} + 17'd8) >> 4);

  always_ff @(posedge clk) begin
    if (side_q[3].zc) begin
      index_q <= IndexW'(-rounded);
    end else begin
      unique case (side_q[3].code)
        2'd0: index_q <= IndexW'(2560);
        2'd1: index_q <= IndexW'(3584);
        2'd2: index_q <= IndexW'(512);
        default: index_q <= IndexW'(1536);
      endcase
    end
  end

  // quadrant fold
  logic [IndexW-1:0] cos_position;
  logic [10:0] sin_index_q;
  logic [10:0] cos_index_q;
  logic sin_negate_q;
  logic cos_negate_q;
  logic sin_negate_t;
  logic cos_negate_t;

  assign cos_position = index_q + IndexW'(1024);

  function automatic logic [10:0] fold_index(input logic [10:0] position);
    if (position[10]) return 11'd1024 - {1'b0, position[9:0]};
    return {1'b0, position[9:0]};
  endfunction

  always_ff @(posedge clk) begin
    sin_index_q  <= fold_index(index_q[10:0]);
    cos_index_q  <= fold_index(cos_position[10:0]);
    sin_negate_q <= index_q[11];
    cos_negate_q <= cos_position[11];
    sin_negate_t <= sin_negate_q;
    cos_negate_t <= cos_negate_q;
  end

  // tables
  logic [TableW-1:0] sin_value;
  logic [TableW-1:0] cos_value;

  ykp_ul_ref_sine u_sine (
      .clk  (clk),
      .index(sin_index_q),
      .value(sin_value)
  );

  ykp_ul_ref_sine u_cosine (
      .clk  (clk),
      .index(cos_index_q),
      .value(cos_value)
  );

  function automatic logic signed [RefW-1:0] signed_value(input logic [TableW-1:0] magnitude,
                                                          input logic negate);
    logic signed [RefW-1:0] wide;
    wide = $signed({1'b0, magnitude});
    return negate ? -wide : wide;
  endfunction

  // output fifo
  typedef struct packed {
    cell_t cell_id;
    logic  last;
    ref_t  value;
  } entry_t;

  entry_t push_entry;
  entry_t head_entry;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  logic unused_fifo_full;
  logic discard;
  logic [NumCells-1:0][FifoCountW-1:0] cell_count_q;

  assign push_entry = '{
          cell_id: side_q[Stages].cell_id,
          last: side_q[Stages].last,
          value: '{
              q: signed_value(sin_value, sin_negate_t),
              i: signed_value(cos_value, cos_negate_t)
          }
      };
  assign fifo_push = side_valid_q[Stages] && !ctl.abort[side_q[Stages].cell_id];
  assign discard = !fifo_empty && ctl.abort[head_entry.cell_id];
  assign fifo_pop = (refseq.valid && refseq.ready) || discard;

  ykp_fe_fifo #(
      .Width($bits(entry_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .push(fifo_push),
      .push_data(push_entry),
      .pop(fifo_pop),
      .pop_data(head_entry),
      .empty(fifo_empty),
      .full(unused_fifo_full)
  );

  assign refseq.valid = !fifo_empty && !ctl.abort[head_entry.cell_id];
  assign refseq.value = head_entry.value;
  assign refseq.last = head_entry.last;
  assign refseq.cell_id = head_entry.cell_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
      cell_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + FifoCountW'(fifo_push) - FifoCountW'(fifo_pop);
      for (int c = 0; c < NumCells; c++) begin
        cell_count_q[c] <= cell_count_q[c]
            + FifoCountW'(fifo_push && push_entry.cell_id == cell_t'(c))
            - FifoCountW'(fifo_pop && head_entry.cell_id == cell_t'(c));
      end
    end
  end

  // work held per cell
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      ctl.ref_busy[c] = queue_busy[c] || (active_q && cell_q == cell_t'(c)) ||
          (cell_count_q[c] != '0);
      for (int s = 1; s <= Stages; s++) begin
        if (side_valid_q[s] && side_q[s].cell_id == cell_t'(c)) ctl.ref_busy[c] = 1'b1;
      end
    end
  end

endmodule
