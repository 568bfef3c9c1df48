// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_axi_mem #(
    parameter int unsigned DataW = 64,
    parameter int unsigned MaxReads = 4,
    parameter int unsigned MaxWrites = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        cycle,
    // read address
    input  logic            [ 0:0] arid,
    input  logic            [39:0] araddr,
    input  logic            [ 7:0] arlen,
    input  logic                   arvalid,
    output logic                   arready,
    // read data
    output logic            [ 0:0] rid,
    output logic       [DataW-1:0] rdata,
    output logic            [ 1:0] rresp,
    output logic                   rlast,
    output logic                   rvalid,
    input  logic                   rready,
    // write address
    input  logic            [ 0:0] awid,
    input  logic            [39:0] awaddr,
    input  logic            [ 7:0] awlen,
    input  logic                   awvalid,
    output logic                   awready,
    // write data
    input  logic       [DataW-1:0] wdata,
    input  logic     [DataW/8-1:0] wstrb,
    input  logic                   wlast,
    input  logic                   wvalid,
    output logic                   wready,
    // write response
    output logic            [ 0:0] bid,
    output logic            [ 1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready
);

  import ykp_tb_pkg::*;

  localparam int unsigned NumIds = 2;
  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned ByteShift = $clog2(Bytes);

  typedef struct {
    logic [0:0] id;
    logic [39:0] address;
    int unsigned beats;
    longint unsigned due;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [DataW-1:0] data[$];
    logic [Bytes-1:0] strb[$];
  } wburst_t;

  typedef struct {
    burst_t head;
    logic [DataW-1:0] data[$];
    logic [Bytes-1:0] strb[$];
  } wresp_t;

  // sparse memory of bus words
  logic [DataW-1:0] memory[longint unsigned];

  // injected error responses
  logic [39:0] read_error_address[$];
  logic [1:0] read_error_resp[$];
  logic [39:0] write_error_address[$];
  logic [1:0] write_error_resp[$];
  int unsigned write_error_id[$];
  int unsigned write_error_burst[$];
  logic [1:0] write_error_burst_resp[$];
  int unsigned write_bursts[NumIds];
  int unsigned read_error_id[$];
  int unsigned read_error_burst[$];
  logic [1:0] read_error_burst_resp[$];
  int unsigned read_bursts[NumIds];

  // write responses of an ID held back while set
  bit hold_responses[NumIds];

  // timing knobs
  int unsigned ready_chance;
  int unsigned valid_chance;
  int unsigned latency_max;
  int unsigned latency_min;
  bit interleave;
  ykp_tb_rng rng;

  // channel state
  burst_t read_queue[NumIds][$];
  burst_t aw_queue[$];
  wburst_t w_done[$];
  wburst_t w_open;
  wresp_t b_queue[NumIds][$];
  bit read_active;
  burst_t read_burst;
  int unsigned read_beat;
  bit write_resp_active;
  int unsigned reads_outstanding;

  // read bursts in progress per ID, when the IDs interleave beat by beat
  bit id_active[NumIds];
  burst_t id_burst[NumIds];
  int unsigned id_beat[NumIds];
  int unsigned beat_owner;

  initial begin
    ready_chance = 70;
    valid_chance = 80;
    latency_max = 40;
    latency_min = 0;
    interleave = 0;
    rng = new(1);
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    clear_state();
  end

  function automatic void configure(int unsigned seed, int unsigned ready_percent,
                                    int unsigned valid_percent, int unsigned latency,
                                    int unsigned latency_floor = 0);
    rng = new(seed);
    ready_chance = ready_percent;
    valid_chance = valid_percent;
    latency_max = latency;
    latency_min = latency_floor > latency ? latency : latency_floor;
  endfunction

  function automatic longint unsigned delay();
    return latency_min + rng.below(latency_max - latency_min + 1);
  endfunction

  // read data of the two IDs interleaved beat by beat
  function automatic void set_interleave(bit enable);
    interleave = enable;
  endfunction

  function automatic void clear_state();
    for (int id = 0; id < NumIds; id++) begin
      read_queue[id].delete();
      b_queue[id].delete();
      write_bursts[id] = 0;
      read_bursts[id] = 0;
      id_active[id] = 0;
      id_beat[id] = 0;
      hold_responses[id] = 0;
    end
    beat_owner = 0;
    aw_queue.delete();
    w_done.delete();
    w_open.data.delete();
    w_open.strb.delete();
    read_active = 0;
    read_beat = 0;
    write_resp_active = 0;
    reads_outstanding = 0;
  endfunction

  // mem.hex: byte address of a bus word, then its data
  function automatic bit load(string path);
    int fd;
    int fields;
    string text;
    logic [39:0] address;
    logic [DataW-1:0] data;
    int line_number = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line_number++;
      if (text.len() < 2 || text[0] == "#") continue;
      fields = $sscanf(text, "%h %h", address, data);
      if (fields != 2 || address % Bytes != 0) begin
        check_fail($sformatf("%s line %0d: cannot parse '%s'", path, line_number, text));
        $fclose(fd);
        return 0;
      end
      memory[longint'(address>>ByteShift)] = data;
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic logic [DataW-1:0] read_word(logic [39:0] address);
    longint unsigned key = longint'(address >> ByteShift);
    if (memory.exists(key)) return memory[key];
    return '0;
  endfunction

  function automatic void write_word(logic [39:0] address, logic [DataW-1:0] data);
    memory[longint'(address>>ByteShift)] = data;
  endfunction

  function automatic void add_read_error(logic [39:0] address, logic [1:0] resp);
    read_error_address.push_back(address);
    read_error_resp.push_back(resp);
  endfunction

  function automatic void add_write_error(logic [39:0] address, logic [1:0] resp);
    write_error_address.push_back(address);
    write_error_resp.push_back(resp);
  endfunction

  // error on the n-th write burst of an ID, counted from 1 since reset
  function automatic void add_write_error_burst(int unsigned id, int unsigned burst,
                                                logic [1:0] resp);
    write_error_id.push_back(id);
    write_error_burst.push_back(burst);
    write_error_burst_resp.push_back(resp);
  endfunction

  // error on the n-th read burst of an ID, counted from 1 since reset
  function automatic void add_read_error_burst(int unsigned id, int unsigned burst,
                                               logic [1:0] resp);
    read_error_id.push_back(id);
    read_error_burst.push_back(burst);
    read_error_burst_resp.push_back(resp);
  endfunction

  function automatic void hold_write_responses(int unsigned id, bit hold);
    hold_responses[id] = hold;
  endfunction

  function automatic void clear_errors();
    read_error_id.delete();
    read_error_burst.delete();
    read_error_burst_resp.delete();
    read_error_address.delete();
    read_error_resp.delete();
    write_error_address.delete();
    write_error_resp.delete();
    write_error_id.delete();
    write_error_burst.delete();
    write_error_burst_resp.delete();
  endfunction

  // A write error answers one burst only: the first that covers its address, or the burst of
  // its count. Read errors hold until cleared.
  function automatic logic [1:0] write_error_for(logic [0:0] id, logic [39:0] address,
                                                 int unsigned beats);
    logic [39:0] last = address + 40'(Bytes * beats);
    logic [1:0] resp;
    write_bursts[id]++;
    foreach (write_error_id[i]) begin
      if (write_error_id[i] == id && write_error_burst[i] == write_bursts[id]) begin
        resp = write_error_burst_resp[i];
        write_error_id.delete(i);
        write_error_burst.delete(i);
        write_error_burst_resp.delete(i);
        return resp;
      end
    end
    foreach (write_error_address[i]) begin
      if (write_error_address[i] >= address && write_error_address[i] < last) begin
        resp = write_error_resp[i];
        write_error_address.delete(i);
        write_error_resp.delete(i);
        return resp;
      end
    end
    return 2'b00;
  endfunction

  // a read error by count answers its burst only
  function automatic logic [1:0] read_error_for(logic [0:0] id, logic [39:0] address,
                                                int unsigned beats);
    logic [1:0] resp;
    read_bursts[id]++;
    foreach (read_error_id[i]) begin
      if (read_error_id[i] == id && read_error_burst[i] == read_bursts[id]) begin
        resp = read_error_burst_resp[i];
        read_error_id.delete(i);
        read_error_burst.delete(i);
        read_error_burst_resp.delete(i);
        return resp;
      end
    end
    return error_for(address, beats, 0);
  endfunction

  function automatic logic [1:0] error_for(logic [39:0] address, int unsigned beats, bit write);
    logic [39:0] last = address + 40'(Bytes * beats);
    if (write) begin
      foreach (write_error_address[i])
      if (write_error_address[i] >= address && write_error_address[i] < last)
        return write_error_resp[i];
    end else begin
      foreach (read_error_address[i])
      if (read_error_address[i] >= address && read_error_address[i] < last)
        return read_error_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic int unsigned write_count();
    int unsigned count = aw_queue.size();
    for (int id = 0; id < NumIds; id++) count += b_queue[id].size();
    return count + (write_resp_active ? 1 : 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_state();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      step_read_address();
      if (interleave) step_read_data_interleaved();
      else step_read_data();
      step_write();
      step_write_response();
    end
  end

  // read address
  task automatic step_read_address();
    burst_t burst;
    if (arvalid && arready) begin
      burst.id = arid;
      burst.address = araddr;
      burst.beats = int'(arlen) + 1;
      burst.due = cycle + delay();
      burst.resp = read_error_for(arid, araddr, burst.beats);
      read_queue[arid].push_back(burst);
      reads_outstanding++;
    end
    arready <= reads_outstanding < MaxReads && rng.percent(ready_chance);
  endtask

  // read data, bursts of the two IDs may be returned out of order
  task automatic step_read_data();
    bit beat_taken = rvalid && rready;
    int unsigned pick;
    if (beat_taken) begin
      read_beat++;
      if (read_beat == read_burst.beats) begin
        read_active = 0;
        reads_outstanding--;
      end
    end
    if (!read_active) begin
      pick = rng.below(NumIds);
      for (int k = 0; k < NumIds; k++) begin
        int id = (pick + k) % NumIds;
        if (!read_active && read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) begin
          read_burst  = read_queue[id].pop_front();
          read_active = 1;
          read_beat   = 0;
        end
      end
    end
    if (rvalid && !rready) begin
      // hold the beat
    end else if (read_active && rng.percent(valid_chance)) begin
      rvalid <= 1'b1;
      rid    <= read_burst.id;
      rdata  <= read_word(read_burst.address + 40'(Bytes * read_beat));
      rresp  <= read_burst.resp;
      rlast  <= read_beat + 1 == read_burst.beats;
    end else begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end
  endtask

  // read data, a burst of each ID open at once and every beat from either
  task automatic step_read_data_interleaved();
    int unsigned pick;
    int chosen;
    if (rvalid && rready) begin
      id_beat[beat_owner]++;
      if (id_beat[beat_owner] == id_burst[beat_owner].beats) begin
        id_active[beat_owner] = 0;
        reads_outstanding--;
      end
    end
    for (int id = 0; id < NumIds; id++) begin
      if (!id_active[id] && read_queue[id].size() != 0 && read_queue[id][0].due <= cycle) begin
        id_burst[id]  = read_queue[id].pop_front();
        id_active[id] = 1;
        id_beat[id]   = 0;
      end
    end
    if (rvalid && !rready) return;
    chosen = -1;
    pick   = rng.below(NumIds);
    for (int k = 0; k < NumIds; k++) begin
      int id = (pick + k) % NumIds;
      if (chosen < 0 && id_active[id]) chosen = id;
    end
    if (chosen >= 0 && rng.percent(valid_chance)) begin
      beat_owner = chosen;
      rvalid <= 1'b1;
      rid    <= id_burst[chosen].id;
      rdata  <= read_word(id_burst[chosen].address + 40'(Bytes * id_beat[chosen]));
      rresp  <= id_burst[chosen].resp;
      rlast  <= id_beat[chosen] + 1 == id_burst[chosen].beats;
    end else begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end
  endtask

  // write address and data; W follows AW order
  task automatic step_write();
    burst_t burst;
    wresp_t response;
    if (awvalid && awready) begin
      burst.id = awid;
      burst.address = awaddr;
      burst.beats = int'(awlen) + 1;
      burst.due = 0;
      burst.resp = write_error_for(awid, awaddr, burst.beats);
      aw_queue.push_back(burst);
    end
    if (wvalid && wready) begin
      w_open.data.push_back(wdata);
      w_open.strb.push_back(wstrb);
      if (wlast) begin
        w_done.push_back(w_open);
        w_open.data.delete();
        w_open.strb.delete();
      end
    end
    while (aw_queue.size() != 0 && w_done.size() != 0) begin
      response.head = aw_queue.pop_front();
      response.data = w_done[0].data;
      response.strb = w_done[0].strb;
      void'(w_done.pop_front());
      if (response.data.size() != response.head.beats) begin
        check_fail($sformatf(
                   "AXI write at 0x%0h: %0d data beats for awlen %0d",
                   response.head.address,
                   response.data.size(),
                   response.head.beats - 1
                   ));
      end
      response.head.due = cycle + delay();
      b_queue[response.head.id].push_back(response);
    end
    awready <= write_count() < MaxWrites && rng.percent(ready_chance);
    wready  <= rng.percent(ready_chance);
  endtask

  // write response; memory takes the data when the response is raised
  wresp_t b_current;
  task automatic step_write_response();
    int unsigned pick;
    if (bvalid && bready) begin
      write_resp_active = 0;
    end
    if (bvalid && !bready) return;
    if (!write_resp_active && rng.percent(valid_chance)) begin
      pick = rng.below(NumIds);
      for (int k = 0; k < NumIds; k++) begin
        int id = (pick + k) % NumIds;
        if (!write_resp_active && !hold_responses[id] && b_queue[id].size() != 0 &&
            b_queue[id][0].head.due <= cycle) begin
          b_current = b_queue[id].pop_front();
          write_resp_active = 1;
          if (b_current.head.resp == 2'b00) begin
            foreach (b_current.data[beat]) begin
              logic [DataW-1:0] merged;
              logic [39:0] address = b_current.head.address + 40'(Bytes * beat);
              merged = read_word(address);
              for (int lane = 0; lane < Bytes; lane++)
              if (b_current.strb[beat][lane]) merged[8*lane+:8] = b_current.data[beat][8*lane+:8];
              write_word(address, merged);
            end
          end
        end
      end
    end
    if (write_resp_active) begin
      bvalid <= 1'b1;
      bid    <= b_current.head.id;
      bresp  <= b_current.head.resp;
    end else begin
      bvalid <= 1'b0;
    end
  endtask

endmodule
