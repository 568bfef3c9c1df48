// the bench computes in wide integers and its models update their own state with blocking
// writes on clock edges, read by no design process
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
// the bench classes live in their package
/* verilator lint_off DECLFILENAME */
package ykp_tb_pkg;

  localparam int unsigned NumCells = 2;
  localparam int unsigned RecWords = 4;

  // A record written after a drop can carry its flag this many records ahead of the gap: the 68
  // records that the report queue holds until their answers, with a margin.
  localparam int unsigned FlagAhead = 74;

  typedef logic [RecWords-1:0][63:0] rec_t;

  // check counters
  int unsigned passed_count;
  int unsigned failed_count;

  function automatic void check_pass();
    passed_count++;
  endfunction

  // under Verilator a failure is printed with $display, because its $error upset the
  // nonblocking writes pending in the calling process; the closing line carries the verdict
  function automatic void check_fail(string message);
    failed_count++;
`ifdef VERILATOR
    $display("%%Error: [%0t] %s", $time, message);
`else
    $error("%s", message);
`endif
  endfunction

  function automatic void check_equal(string what, longint unsigned observed,
                                      longint unsigned expected);
    if (observed == expected) begin
      check_pass();
    end else begin
      check_fail($sformatf("%s: expected 0x%0h, observed 0x%0h", what, expected, observed));
    end
  endfunction

  function automatic void check_true(string what, bit condition);
    if (condition) begin
      check_pass();
    end else begin
      check_fail(what);
    end
  endfunction

  // xorshift generator, so that every simulator draws the same sequence from one seed
  class ykp_tb_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  function automatic string rec_text(rec_t rec);
    return $sformatf("%016h %016h %016h %016h", rec[0], rec[1], rec[2], rec[3]);
  endfunction

  // expected records of one cell, from the model
  class ykp_tb_expect;
    rec_t record[$];
    rec_t mask[$];
    int unsigned line[$];
    bit taken[$];
  endclass

  typedef struct {
    int cell_id;
    int unsigned subframe;
    longint unsigned beat;
  } last_beat_t;

  class ykp_tb_scoreboard;
    ykp_tb_expect expect_list[NumCells];

    // progress of the current run
    int unsigned position[NumCells];
    int unsigned dropped[NumCells];
    int unsigned extra[NumCells];
    int unsigned mismatches[NumCells];
    int unsigned written[NumCells];
    int unsigned write_errors[NumCells];
    int unsigned next_seq[NumCells];

    // overflow flag: a lost record carried it, so the next counted record must; counted records
    // that may repeat it because their writes went out before the flagged one was answered; a
    // flag seen ahead of its gap, with its sequence number
    bit flag_owed[NumCells];
    int unsigned flag_repeats[NumCells];
    bit flag_ahead[NumCells];
    int unsigned flag_ahead_seq[NumCells];

    // records in ring order, for the software reads
    rec_t ring_record[NumCells][int unsigned];
    bit ring_error[NumCells][int unsigned];

    // report ring registers as last written by the host
    longint unsigned rring_base[NumCells];
    int unsigned rring_log2[NumCells];

    // latency
    last_beat_t last_beats[$];
    longint unsigned stream_start;
    bit streaming;
    longint unsigned latency_bound;
    longint unsigned latency_max;
    int unsigned latency_count;
    bit verbose;

    // The records of different occasions of a cell may interleave. Each written record is then
    // matched with the first record not yet seen of its occasion (subframe and tag), and its
    // sequence number is checked only for contiguity.
    bit free_order;

    // at most this many record writes of a cell without their response, 0 for no check
    int unsigned writes_allowed;

    // every error response that counts has at least this many writes of its cell raised behind
    // it, and at least one such response arrives; 0 for no check
    int unsigned errors_behind;
    int unsigned errors_behind_seen;

    // records of an aborted tag must not be answered from this cycle on, 0 for no check
    longint unsigned stale_from[NumCells];
    logic [7:0] stale_tag[NumCells];

    function new();
      foreach (expect_list[c]) expect_list[c] = new();
      verbose = 0;
      free_order = 0;
      writes_allowed = 0;
      errors_behind = 0;
      errors_behind_seen = 0;
      foreach (stale_from[c]) stale_from[c] = 0;
      latency_bound = 0;
      stream_start = 0;
      clear_run();
    endfunction

    function void clear_run();
      foreach (position[c]) begin
        position[c] = 0;
        dropped[c] = 0;
        extra[c] = 0;
        mismatches[c] = 0;
        written[c] = 0;
        write_errors[c] = 0;
        next_seq[c] = 0;
        flag_owed[c] = 0;
        flag_repeats[c] = 0;
        flag_ahead[c] = 0;
        ring_record[c].delete();
        ring_error[c].delete();
        rring_base[c] = 0;
        rring_log2[c] = 0;
      end
      streaming = 0;
      latency_max = 0;
      latency_count = 0;
    endfunction

    function int unsigned expected_total();
      int unsigned total = 0;
      foreach (expect_list[c]) total += expect_list[c].record.size();
      return total;
    endfunction

    function int unsigned consumed_total();
      int unsigned total = 0;
      foreach (position[c]) total += position[c];
      return total;
    endfunction

    function bit all_seen();
      foreach (position[c]) if (position[c] < expect_list[c].record.size()) return 0;
      return 1;
    endfunction

    // expected.txt
    function bit load_expected(string path);
      int fd;
      string text;
      string keyword;
      int line_number = 0;
      bit have_mask = 0;
      rec_t pending_mask;
      rec_t words;
      logic [63:0] w0, w1, w2, w3;
      int cell_id;
      int mask_cell;
      int fields;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        check_fail($sformatf("cannot open %s", path));
        return 0;
      end
      while ($fgets(
          text, fd
      ) > 0) begin
        line_number++;
        keyword = "";
        fields  = $sscanf(text, "%s", keyword);
        if (fields < 1 || keyword.len() == 0 || keyword[0] == "#") continue;
        if (keyword == "MASK") begin
          fields = $sscanf(text, "MASK %d %h %h %h %h", mask_cell, w0, w1, w2, w3);
          pending_mask = {w3, w2, w1, w0};
          if (fields != 5 || mask_cell < 0 || mask_cell >= NumCells) begin
            check_fail($sformatf("%s line %0d: cannot parse '%s'", path, line_number, text));
            $fclose(fd);
            return 0;
          end
          have_mask = 1;
          continue;
        end
        fields = $sscanf(text, "%d %h %h %h %h", cell_id, w0, w1, w2, w3);
        words  = {w3, w2, w1, w0};
        if (fields != 5 || cell_id < 0 || cell_id >= NumCells) begin
          check_fail($sformatf("%s line %0d: cannot parse '%s'", path, line_number, text));
          $fclose(fd);
          return 0;
        end
        if (have_mask && mask_cell != cell_id) begin
          check_fail($sformatf(
                     "%s line %0d: mask of cell %0d before a record of cell %0d",
                     path,
                     line_number,
                     mask_cell,
                     cell_id
                     ));
        end
        expect_list[cell_id].record.push_back(words);
        expect_list[cell_id].mask.push_back(have_mask ? pending_mask : '1);
        expect_list[cell_id].line.push_back(line_number);
        expect_list[cell_id].taken.push_back(0);
        have_mask = 0;
      end
      $fclose(fd);
      return 1;
    endfunction

    function void add_last_beat(int cell_id, int unsigned subframe, longint unsigned beat);
      last_beat_t entry;
      entry.cell_id = cell_id;
      entry.subframe = subframe;
      entry.beat = beat;
      last_beats.push_back(entry);
    endfunction

    // cycle at which the block takes beat k of the lanes
    function longint unsigned beat_cycle(longint unsigned beat);
      return stream_start + (125 * beat) / 96;
    endfunction

    // A record whose write response arrived, in write order of its cell. Each record goes to the
    // slot of RRING_WR, which only an OKAY response advances; a record with an error response is
    // lost and the next one takes its slot.
    function void record_written(int cell_id, longint unsigned address, rec_t rec, bit error,
                                 longint unsigned cycle);
      int unsigned ring_index = written[cell_id] & 16'hFFFF;
      longint unsigned expected_address;
      int unsigned ring_size = 1 << (rring_log2[cell_id] > 12 ? 12 : rring_log2[cell_id]);

      expected_address = rring_base[cell_id] + 32 * (ring_index % ring_size);
      check_equal($sformatf("cell %0d record %0d address", cell_id, written[cell_id]), address,
                  expected_address);
      if (stale_from[cell_id] != 0 && cycle >= stale_from[cell_id] &&
          rec[0][55:48] == stale_tag[cell_id]) begin
        check_fail($sformatf("cell %0d record of tag %0d from before the abort written after it: %s",
                             cell_id, stale_tag[cell_id], rec_text(rec)));
      end
      if (error) begin
        write_errors[cell_id]++;
        $display("[%0d] cell %0d record seq %0d lost with an error response at ring index %0d",
                 cycle, cell_id, rec[0][31:16], ring_index);
      end else begin
        ring_record[cell_id][ring_index] = rec;
        ring_error[cell_id][ring_index]  = 0;
        written[cell_id]++;
      end
      if (verbose) $display("[%0d] cell %0d wrote record %s", cycle, cell_id, rec_text(rec));
      measure_latency(cell_id, rec, cycle);
      compare(cell_id, rec, error);
    endfunction

    function void measure_latency(int cell_id, rec_t rec, longint unsigned cycle);
      int unsigned rec_type = rec[0][7:0];
      int unsigned subframe = rec[0][47:32];
      longint unsigned latency;

      if (!streaming || (rec_type != 1 && rec_type != 2)) return;
      foreach (last_beats[i]) begin
        if (last_beats[i].cell_id == cell_id && last_beats[i].subframe == subframe) begin
          latency = cycle - beat_cycle(last_beats[i].beat);
          latency_count++;
          if (latency > latency_max) latency_max = latency;
          $display("latency cell %0d subframe %0d type %0d seq %0d: %0d cycles", cell_id, subframe,
                   rec_type, rec[0][31:16], latency);
          if (latency_bound != 0) begin
            check_true($sformatf(
                       "cell %0d subframe %0d record seq %0d latency %0d above bound %0d",
                       cell_id,
                       subframe,
                       rec[0][31:16],
                       latency,
                       latency_bound
                       ), latency <= latency_bound);
          end
          return;
        end
      end
    endfunction

    function bit masked_equal(rec_t observed, rec_t expected, rec_t mask);
      return ((observed ^ expected) & mask) == '0;
    endfunction

    // The overflow flag of a drop is pending from the drop until a record that carries it, and
    // whose write was issued in or after the cycle of the last drop, is answered OKAY and counted.
    // Every record written while it is pending carries it. A flag may therefore sit on a queued
    // record ahead of the gap, or on a few records in a row, and a lost record hands it on to the
    // next counted one. The cycles of the drops are not seen here, so the directed overflow tests
    // check the flag of each write against them.
    function void check_flag(int cell_id, int unsigned seq, int unsigned gap, bit overflow,
                             bit lost);
      bit fine = 1;
      string why = "";
      bit repeat_allowed = flag_repeats[cell_id] != 0 || flag_ahead[cell_id];

      if (gap != 0 && !overflow && !flag_ahead[cell_id]) begin
        fine = 0;
        why  = $sformatf("expected seq %0d, no overflow flag (missing)", next_seq[cell_id]);
      end
      if (flag_owed[cell_id] && !lost && !overflow) begin
        fine = 0;
        why  = "no overflow flag, although a lost record before it carried the flag";
      end
      if (gap != 0) begin
        flag_ahead[cell_id] = 0;
      end else if (overflow && !flag_owed[cell_id] && !repeat_allowed) begin
        flag_ahead[cell_id] = 1;
        flag_ahead_seq[cell_id] = seq;
      end
      if (flag_ahead[cell_id] && ((seq - flag_ahead_seq[cell_id]) & 16'hFFFF) > FlagAhead) begin
        fine = 0;
        why = $sformatf("overflow flag at seq %0d with no dropped record", flag_ahead_seq[cell_id]);
        flag_ahead[cell_id] = 0;
      end
      if (fine) check_pass();
      else check_fail($sformatf("cell %0d seq %0d: %s", cell_id, seq, why));

      // A counted record with the flag clears it, unless a drop fell while its write was out. The
      // writes raised behind it before its answer (at most three) may repeat it.
      if (overflow && lost) begin
        flag_owed[cell_id] = 1;
      end else if (overflow) begin
        if (gap == 0 && !flag_owed[cell_id] && flag_repeats[cell_id] != 0) flag_repeats[cell_id]--;
        else flag_repeats[cell_id] = 3;
        flag_owed[cell_id] = 0;
      end else if (!lost) begin
        flag_owed[cell_id] = 0;
        flag_repeats[cell_id] = 0;
      end
    endfunction

    function void compare(int cell_id, rec_t rec, bit lost = 0);
      int unsigned seq = rec[0][31:16];
      bit overflow = rec[0][8];
      int unsigned gap;
      int unsigned count = expect_list[cell_id].record.size();
      rec_t mask;

      // sequence numbers
      if (rec[0][9] != cell_id[0]) begin
        check_fail($sformatf(
                   "cell %0d record with cell field %0d: %s", cell_id, rec[0][9], rec_text(rec)));
      end
      gap = (seq - next_seq[cell_id]) & 16'hFFFF;
      if (gap >= 16'h8000) begin
        check_fail($sformatf(
                   "cell %0d seq %0d: sequence went back from %0d", cell_id, seq, next_seq[cell_id]
                   ));
      end else begin
        check_flag(cell_id, seq, gap, overflow, lost);
      end
      next_seq[cell_id] = (seq + 1) & 16'hFFFF;

      // dropped records are skipped in the expected list
      if (gap != 0 && gap < 16'h8000) begin
        for (int unsigned k = 0; k < gap && position[cell_id] < count; k++) begin
          $display("cell %0d expected record %0d dropped: %s", cell_id, position[cell_id],
                   rec_text(expect_list[cell_id].record[position[cell_id]]));
          position[cell_id]++;
        end
        dropped[cell_id] += gap;
      end

      if (free_order) begin
        compare_free(cell_id, rec);
        return;
      end

      if (position[cell_id] >= count) begin
        extra[cell_id]++;
        check_fail($sformatf(
                   "cell %0d extra record %0d: %s", cell_id, position[cell_id], rec_text(rec)));
        position[cell_id]++;
        return;
      end

      mask = expect_list[cell_id].mask[position[cell_id]];
      // The flag is checked by its own rule above: which record carries it depends on when each
      // write went out, which the model does not know.
      mask[0][8] = 1'b0;
      if (masked_equal(rec, expect_list[cell_id].record[position[cell_id]], mask)) begin
        check_pass();
      end else begin
        mismatches[cell_id]++;
        check_fail({
                   $sformatf(
                       "cell %0d record %0d (expected.txt line %0d) differs\n",
                       cell_id,
                       position[cell_id],
                       expect_list[cell_id].line[position[cell_id]]
                   ),
                   $sformatf(
                       "  expected %s\n", rec_text(expect_list[cell_id].record[position[cell_id]])
                   ),
                   $sformatf("  observed %s\n", rec_text(rec)),
                   $sformatf("  mask     %s", rec_text(mask))
                   });
      end
      position[cell_id]++;
    endfunction

    function automatic bit same_occasion(rec_t a, rec_t b);
      return a[0][47:32] == b[0][47:32] && a[0][55:48] == b[0][55:48];
    endfunction

    function void compare_free(int cell_id, rec_t rec);
      int unsigned count = expect_list[cell_id].record.size();
      int found = -1;
      rec_t mask;
      while (expect_list[cell_id].taken.size() < count) expect_list[cell_id].taken.push_back(0);
      for (int unsigned k = position[cell_id]; k < count; k++) begin
        if (expect_list[cell_id].taken[k]) continue;
        if (same_occasion(rec, expect_list[cell_id].record[k])) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        extra[cell_id]++;
        check_fail($sformatf(
                   "cell %0d extra record of subframe %0d tag %0d: %s",
                   cell_id,
                   rec[0][47:32],
                   rec[0][55:48],
                   rec_text(
                       rec
                   )
                   ));
        return;
      end
      mask = expect_list[cell_id].mask[found];
      mask[0][31:16] = '0;
      mask[0][8] = 1'b0;
      if (masked_equal(rec, expect_list[cell_id].record[found], mask)) begin
        check_pass();
      end else begin
        mismatches[cell_id]++;
        check_fail({
                   $sformatf(
                       "cell %0d record %0d (expected.txt line %0d) differs\n",
                       cell_id,
                       found,
                       expect_list[cell_id].line[found]
                   ),
                   $sformatf("  expected %s\n", rec_text(expect_list[cell_id].record[found])),
                   $sformatf("  observed %s\n", rec_text(rec)),
                   $sformatf("  mask     %s", rec_text(mask))
                   });
      end
      if (found != position[cell_id])
        $display("cell %0d record of subframe %0d tag %0d written ahead of %0d earlier expected records",
                 cell_id, rec[0][47:32], rec[0][55:48], found - position[cell_id]);
      expect_list[cell_id].taken[found] = 1;
      while (position[cell_id] < count && expect_list[cell_id].taken[position[cell_id]])
        position[cell_id]++;
    endfunction

    // missing records at the end of a run
    function void final_check();
      foreach (expect_list[c]) begin
        if (position[c] < expect_list[c].record.size()) begin
          for (int unsigned k = position[c]; k < expect_list[c].record.size(); k++) begin
            $display("cell %0d missing record %0d (expected.txt line %0d): %s", c, k,
                     expect_list[c].line[k], rec_text(expect_list[c].record[k]));
          end
          check_fail($sformatf(
                     "cell %0d: %0d of %0d expected records missing",
                     c,
                     expect_list[c].record.size() - position[c],
                     expect_list[c].record.size()
                     ));
        end else begin
          check_pass();
        end
        $display("cell %0d: %0d records written, %0d expected, %0d dropped, %0d extra,", c,
                 written[c], expect_list[c].record.size(), dropped[c], extra[c]);
        $display("cell %0d: %0d different, %0d write errors", c, mismatches[c], write_errors[c]);
      end
      if (latency_count != 0)
        $display("latency: %0d records, largest %0d cycles", latency_count, latency_max);
      if (errors_behind != 0)
        check_true($sformatf("%0d error responses with writes behind them", errors_behind_seen),
                   errors_behind_seen != 0);
      foreach (flag_ahead[c]) begin
        if (flag_ahead[c])
          check_fail($sformatf("cell %0d: overflow flag at seq %0d with no dropped record after it", c,
                               flag_ahead_seq[c]));
        if (flag_owed[c])
          check_fail($sformatf("cell %0d: the overflow flag of a lost record reached no counted record",
                               c));
      end
    endfunction
  endclass

  ykp_tb_scoreboard scoreboard;

endpackage
