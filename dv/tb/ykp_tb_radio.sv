// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module ykp_tb_radio #(
    parameter int unsigned NumLanes = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  longint unsigned                      cycle,
    output logic            [NumLanes-1:0]       tvalid,
    output logic            [NumLanes-1:0][31:0] tdata,
    output logic            [NumLanes-1:0][ 3:0] tuser,
    input  logic            [NumLanes-1:0]       tready
);

  import ykp_tb_pkg::*;

  logic reset_clocked;
  initial reset_clocked = 1'b0;
  always @(posedge clk) reset_clocked <= !rst_n;

  typedef logic [35:0] beat_t;

  beat_t           lane_beats  [NumLanes][$];
  beat_t           manual_beats[NumLanes][$];
  bit              running;
  bit              done;
  longint unsigned start_cycle;
  longint unsigned next_beat;
  longint unsigned beats_total;

  initial begin
    tvalid = '0;
    tdata = '0;
    tuser = '0;
    running = 0;
    done = 0;
    start_cycle = 0;
    next_beat = 0;
    beats_total = 0;
  end

  // laneL.hex: one beat a line, tuser then tdata
  function automatic bit load(string directory);
    int fd;
    beat_t beat;
    string path;
    beats_total = 0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_beats[lane].delete();
      path = $sformatf("%s/lane%0d.hex", directory, lane);
      fd   = $fopen(path, "r");
      if (fd == 0) begin
        check_fail($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fscanf(fd, "%h", beat) == 1) lane_beats[lane].push_back(beat);
      $fclose(fd);
      if (lane_beats[lane].size() > beats_total) beats_total = lane_beats[lane].size();
    end
    $display("radio: %0d beats a lane from %s", beats_total, directory);
    return 1;
  endfunction

  // called on a rising edge; beat 0 is taken at the next one
  function automatic void start();
    running = 1;
    done = (beats_total == 0);
    start_cycle = cycle + 1;
    next_beat = 0;
  endfunction

  function automatic longint unsigned beat_offset(longint unsigned beat);
    return (125 * beat) / 96;
  endfunction

  // single beats outside a stream, for directed tests
  function automatic void push_beat(int lane, logic [3:0] user, logic [31:0] data);
    manual_beats[lane].push_back({user, data});
  endfunction

  function automatic bit manual_idle();
    for (int lane = 0; lane < NumLanes; lane++) if (manual_beats[lane].size() != 0) return 0;
    return 1;
  endfunction

  // beats change on the falling edge, so one set in the cycle that leaves reset is taken at once
  always @(negedge clk) begin
    if (!rst_n) begin
      running = 0;
      tvalid  = '0;
      for (int lane = 0; lane < NumLanes; lane++) manual_beats[lane].delete();
    end else if (running && !done) begin
      if (cycle >= start_cycle && cycle - start_cycle >= beat_offset(next_beat)) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (next_beat < lane_beats[lane].size()) begin
            tvalid[lane] = 1'b1;
            tuser[lane]  = lane_beats[lane][next_beat][35:32];
            tdata[lane]  = lane_beats[lane][next_beat][31:0];
          end else begin
            tvalid[lane] = 1'b0;
          end
        end
        next_beat++;
        if (next_beat >= beats_total) done = 1;
      end else begin
        tvalid = '0;
      end
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (manual_beats[lane].size() != 0) begin
          beat_t beat;
          beat = manual_beats[lane].pop_front();
          tvalid[lane] = 1'b1;
          tuser[lane] = beat[35:32];
          tdata[lane] = beat[31:0];
        end else begin
          tvalid[lane] = 1'b0;
        end
      end
    end
  end

  // the radio cannot be stalled
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    a_tready_out_of_reset :
    assert property (@(posedge clk) rst_n |-> tready[lane])
    else check_fail($sformatf("lane %0d: tready low out of reset", lane));

    a_tready_in_reset :
    assert property (@(posedge clk) !rst_n && reset_clocked |-> !tready[lane])
    else check_fail($sformatf("lane %0d: tready high in reset", lane));
  end

endmodule
