// =============================================================================
// saw_tb_abort.svh : aborts that land on a pulse in the correlator
// =============================================================================

  // ---------------------------------------------------------------------------
  // Fills and records of one run
  // ---------------------------------------------------------------------------
  // Fills of a range between two address-log marks (a last mark below zero
  // takes the log to its end), with issue and last-beat cycles counted from
  // a time mark, and -1 for a burst not answered in full
  function automatic void run_fills(int first_ar, int last_ar, axi_addr_t low, axi_addr_t high,
                                    int mark, output axi_addr_t addrs[$],
                                    output longint issued[$], output longint answered[$]);
    int last;
    int unsigned serial;
    addrs    = {};
    issued   = {};
    answered = {};
    last     = (last_ar < 0) ? mt_read.ar_log.size() : int'(fill_marks[last_ar]);
    for (int i = int'(fill_marks[first_ar]); i < last; i++) begin
      if (mt_read.ar_log[i] < low || mt_read.ar_log[i] >= high) continue;
      serial = mt_read.ar_serial[i];
      addrs.push_back(mt_read.ar_log[i]);
      issued.push_back(longint'(mt_read.ar_at[serial]) - longint'(time_marks[mark]));
      answered.push_back(mt_read.last_at.exists(serial) ?
                         longint'(mt_read.last_at[serial]) - longint'(time_marks[mark]) : -1);
    end
  endfunction

  function automatic bit job_times(word_t tag, int mark, output longint ready, output longint done);
    foreach (board.jobs[i]) begin
      if (board.jobs[i].tag != tag) continue;
      ready = longint'(int'(board.jobs[i].ready_cycle - word_t'(time_marks[mark])));
      done  = longint'(int'(board.jobs[i].done_cycle - word_t'(time_marks[mark])));
      return 1;
    end
    check_fail($sformatf("no job record %h", tag));
    return 0;
  endfunction

  function automatic longint pulse_time(word_t tag, int index, int mark);
    foreach (board.record_log[i]) begin
      if (board.record_log[i].tag == tag && board.record_log[i].word0[7:0] == REC_PULSE &&
          int'(board.record_log[i].word6[31:16]) == index)
        return longint'(board.record_log[i].posted) - longint'(time_marks[mark]);
    end
    return -1;
  endfunction

  // Fills issued before a cycle are the same lines on the same cycles in
  // both runs, so the run with the fault repeats the one without it cutoff then
  function automatic void same_fills(axi_addr_t clean_addrs[$], longint clean_issued[$],
                                     axi_addr_t addrs[$], longint issued[$], longint cutoff);
    int count;
    int clean_count;
    bit same;
    count       = 0;
    clean_count = 0;
    same        = 1;
    foreach (issued[i]) if (issued[i] < cutoff) count++;
    foreach (clean_issued[i]) if (clean_issued[i] < cutoff) clean_count++;
    same = (count == clean_count);
    for (int i = 0; i < count && same; i++) begin
      if (addrs[i] != clean_addrs[i] || issued[i] != clean_issued[i]) same = 0;
    end
    $display("tb_top %s: %0d fills before cycle %0d with the fault, %0d without it", test, count,
             cutoff, clean_count);
    check(same && count > 0, $sformatf(
          "the fills before cycle %0d differ from the run without the fault", cutoff));
  endfunction

  // ---------------------------------------------------------------------------
  // Fault on a running pulse
  // ---------------------------------------------------------------------------
  // The fault lands at the job record's DONE_CYCLE less the record limit at
  // the earliest (source range empty), or on the last beat of the errored
  // fill. The pulse must have read a line at least least_offset into its
  // template before then, the same pulse of the run without the fault must
  // read and end after it, and no real-time job may hold the correlator
  // over it.
  function automatic void in_flight(axi_addr_t low, axi_addr_t high, longint least_offset,
                                    int clean_ar, int clean_end, int clean_mark, int faulty_ar,
                                    int faulty_end, int faulty_mark, axi_addr_t source_low,
                                    axi_addr_t source_high, word_t faulty_tag, word_t clean_tag,
                                    int index, word_t rt_mask, word_t rt_value, longint limit);
    axi_addr_t addrs[$];
    longint issued[$];
    longint answered[$];
    axi_addr_t clean_addrs[$];
    longint clean_issued[$];
    longint clean_answered[$];
    longint ready;
    longint done;
    longint fault_low;
    longint fault_high;
    longint started;
    longint read_after;
    longint late;
    longint clean_record;
    int rt_in;

    run_fills(faulty_ar, faulty_end, low, high, faulty_mark, addrs, issued, answered);
    run_fills(clean_ar, clean_end, low, high, clean_mark, clean_addrs, clean_issued, clean_answered);
    if (!job_times(faulty_tag, faulty_mark, ready, done)) return;
    if (source_high == '0) begin
      fault_low  = done - limit;
      fault_high = done;
    end else begin
      fault_high = -1;
      foreach (addrs[i]) begin
        if (addrs[i] >= source_low && addrs[i] < source_high) begin
          fault_high = answered[i];
          break;
        end
      end
      if (fault_high < 0) begin
        check_fail($sformatf("no answered fill of %h to %h", source_low, source_high));
        return;
      end
      fault_low = fault_high - 8;
      check(done >= fault_high && done - fault_high <= limit, $sformatf(
            "job %h record at %0d, %0d cycles after the errored fill", faulty_tag, done,
            done - fault_high));
    end

    started = -1;
    foreach (addrs[i]) begin
      if (longint'(addrs[i] - low) >= least_offset && issued[i] < fault_low) started = issued[i];
    end
    read_after = -1;
    foreach (clean_issued[i]) if (clean_issued[i] > fault_high && read_after < 0) read_after = clean_issued[i];
    late = -1;
    foreach (issued[i]) if (issued[i] > fault_high && late < 0) late = issued[i];
    clean_record = pulse_time(clean_tag, index, clean_mark);
    rt_in = 0;
    foreach (board.jobs[i]) begin
      longint rt_ready;
      longint rt_done;
      if ((board.jobs[i].tag & rt_mask) != rt_value) continue;
      rt_ready = longint'(int'(board.jobs[i].ready_cycle - word_t'(time_marks[faulty_mark])));
      rt_done  = longint'(int'(board.jobs[i].done_cycle - word_t'(time_marks[faulty_mark])));
      if (rt_ready <= fault_high && rt_done >= fault_low) begin
        rt_in++;
        $display("tb_top %s: real-time job %h ready %0d, done %0d", test, board.jobs[i].tag,
                 rt_ready, rt_done);
      end
    end
    $display("tb_top %s: fault at %0d to %0d, job record %0d, line at least %0d bytes in read at %0d, without the fault a read at %0d and pulse %0d written at %0d, read after the fault at %0d, %0d real-time jobs in between",
             test, fault_low, fault_high, done, least_offset, started, read_after, index,
             clean_record, late, rt_in);
    check(started >= 0, $sformatf("no line %0d bytes into %h read before the fault at %0d",
                                  least_offset, low, fault_low));
    check(read_after > fault_high && clean_record > fault_high, $sformatf(
          "without the fault the pulse read last at %0d and was written at %0d, not after %0d",
          read_after, clean_record, fault_high));
    check(late < 0, $sformatf("fill of %h issued at %0d after the fault", low, late));
    check(rt_in == 0, $sformatf("%0d real-time jobs between ready and record over the fault",
                                rt_in));
    same_fills(clean_addrs, clean_issued, addrs, issued, fault_low);
  endfunction

  // ---------------------------------------------------------------------------
  // Fault on a suspended pulse
  // ---------------------------------------------------------------------------
  // The errored fill was issued before the real-time job became ready, and
  // its last beat comes while the real-time pulse runs: at least work - 1
  // cycles before that job's record and drain cycles before it. Without the
  // fault the suspended pulse is written less than work - drain cycles after
  // the real-time record, which a rerun from its start cannot reach.
  function automatic void suspended(axi_addr_t low, axi_addr_t high, axi_addr_t bad_low,
                                    axi_addr_t bad_high, int clean_ar, int clean_end,
                                    int clean_mark, int faulty_ar, int faulty_mark,
                                    word_t faulty_tag, word_t clean_tag, int index,
                                    word_t rt_clean, word_t rt_faulty, longint work,
                                    longint drain_cycles, longint limit);
    axi_addr_t addrs[$];
    longint issued[$];
    longint answered[$];
    axi_addr_t clean_addrs[$];
    longint clean_issued[$];
    longint clean_answered[$];
    longint bad_issued;
    longint fault_low;
    longint fault_high;
    longint ready;
    longint done;
    longint rt_ready;
    longint rt_done;
    longint clean_ready;
    longint clean_done;
    longint clean_record;

    run_fills(faulty_ar, -1, low, high, faulty_mark, addrs, issued, answered);
    run_fills(clean_ar, clean_end, low, high, clean_mark, clean_addrs, clean_issued, clean_answered);
    fault_high = -1;
    foreach (addrs[i]) begin
      if (addrs[i] >= bad_low && addrs[i] < bad_high) begin
        bad_issued = issued[i];
        fault_high = answered[i];
        break;
      end
    end
    if (fault_high < 0) begin
      check_fail($sformatf("no answered fill of %h to %h", bad_low, bad_high));
      return;
    end
    fault_low = fault_high - 8;
    if (!job_times(faulty_tag, faulty_mark, ready, done)) return;
    if (!job_times(rt_faulty, faulty_mark, rt_ready, rt_done)) return;
    if (!job_times(rt_clean, clean_mark, clean_ready, clean_done)) return;
    clean_record = pulse_time(clean_tag, index, clean_mark);
    $display("tb_top %s: fill %h issued at %0d, errored at %0d, job record %0d, real-time job ready %0d and done %0d (%0d and %0d without the fault), pulse %0d written at %0d without the fault",
             test, bad_low, bad_issued, fault_high, done, rt_ready, rt_done, clean_ready,
             clean_done, index, clean_record);
    check(done >= fault_high && done - fault_high <= limit, $sformatf(
          "job %h record at %0d, %0d cycles after the errored fill", faulty_tag, done,
          done - fault_high));
    check(bad_issued < rt_ready, $sformatf(
          "fill %h issued at %0d, not before the real-time job was ready at %0d", bad_low,
          bad_issued, rt_ready));
    check(rt_done - (work - 1) <= fault_low && fault_high <= rt_done - drain_cycles, $sformatf(
          "fill answered at %0d, outside the real-time pulse %0d to %0d", fault_high,
          rt_done - (work - 1), rt_done - drain_cycles));
    check(clean_ready == rt_ready, $sformatf(
          "real-time job ready at %0d, at %0d without the fault", rt_ready, clean_ready));
    check(clean_record > clean_done && clean_record - clean_done < work - drain_cycles, $sformatf(
          "without the fault pulse %0d written %0d cycles after the real-time record, a resume takes under %0d",
          index, clean_record - clean_done, work - drain_cycles));
    same_fills(clean_addrs, clean_issued, addrs, issued, fault_low);
  endfunction

  // ---------------------------------------------------------------------------
  // Lines kept by a watchdog expiry
  // ---------------------------------------------------------------------------
  // Of the listed lines, the next job refills each line that the aborted
  // pulse had not requested before its job record, and none that it had,
  // because a fill still on the bus at a watchdog expiry is installed
  function automatic void kept_lines(axi_addr_t low, axi_addr_t high, int faulty_ar, int next_ar,
                                     word_t faulty_tag, axi_addr_t lines[$]);
    axi_addr_t addrs[$];
    longint issued[$];
    longint answered[$];
    axi_addr_t next_addrs[$];
    longint next_issued[$];
    longint next_answered[$];
    bit refilled[axi_addr_t];
    longint ready;
    longint done;
    int kept;
    int late;
    int lost;
    int repeats;

    time_marks[-1] = 0;
    run_fills(faulty_ar, next_ar, low, high, -1, addrs, issued, answered);
    run_fills(next_ar, -1, low, high, -1, next_addrs, next_issued, next_answered);
    if (!job_times(faulty_tag, -1, ready, done)) return;
    repeats = 0;
    foreach (next_addrs[i]) begin
      if (refilled.exists(next_addrs[i])) repeats++;
      refilled[next_addrs[i]] = 1;
    end
    kept = 0;
    late = 0;
    lost = 0;
    foreach (lines[k]) begin
      longint back;
      back = -2;
      foreach (addrs[i]) begin
        if (addrs[i] == lines[k] && issued[i] <= done) back = answered[i];
      end
      if (back == -2) begin
        lost++;
        check(refilled.exists(lines[k]), $sformatf(
              "line %h, not requested before the job record at %0d, is not filled again",
              lines[k], done));
      end else begin
        kept++;
        if (back < 0 || back > done) late++;
        check(!refilled.exists(lines[k]), $sformatf(
              "line %h, requested before the job record at %0d and back at %0d, filled again",
              lines[k], done, back));
      end
    end
    foreach (next_addrs[i]) begin
      bit listed;
      listed = 0;
      foreach (lines[k]) if (lines[k] == next_addrs[i]) listed = 1;
      check(listed, $sformatf("line %h filled by the next job, which holds it", next_addrs[i]));
    end
    $display("tb_top %s: job record at %0d, %0d lines kept and not filled again (%0d back after the record), %0d not requested and filled again, %0d fills by the next job, %0d repeated",
             test, done, kept, late, lost, next_addrs.size(), repeats);
    check(repeats == 0 && kept > 0 && late > 0 && lost > 0, $sformatf(
          "%0d lines kept, %0d of them back after the record, %0d lost, %0d repeated fills", kept,
          late, lost, repeats));
  endfunction

  function automatic void done_from(word_t tag, int mark, longint least, longint most);
    longint ready;
    longint done;
    if (!job_times(tag, mark, ready, done)) return;
    $display("tb_top %s: job %h record %0d cycles after mark %0d, expected %0d to %0d", test, tag,
             done, mark, least, most);
    check(done >= least && done <= most, $sformatf(
          "job %h record %0d cycles after mark %0d, outside %0d to %0d", tag, done, mark, least,
          most));
  endfunction

  // Fills of a range issued since an address-log mark, the earlier runs of
  // a test left out
  task fill_wait_from(int mark, axi_addr_t low, axi_addr_t high, int count,
                      longint unsigned limit);
    axi_addr_t addrs[$];
    longint issued[$];
    longint answered[$];
    longint unsigned first;
    first = sys.cycle;
    time_marks[-1] = 0;
    forever begin
      run_fills(mark, -1, low, high, -1, addrs, issued, answered);
      if (addrs.size() >= count || sys.cycle - first >= limit) break;
      @(posedge sys.clk);
    end
    check(addrs.size() >= count, $sformatf("%0d fills of %h to %h not issued in %0d cycles", count,
                                           low, high, limit));
  endtask

  task wait_from(int mark, longint unsigned cycles);
    if (sys.cycle > time_marks[mark] + cycles) begin
      check_fail($sformatf("cycle %0d already past mark %0d and %0d cycles", sys.cycle, mark,
                           cycles));
      return;
    end
    $display("tb_top %s: waiting %0d cycles for mark %0d and %0d", test,
             time_marks[mark] + cycles - sys.cycle, mark, cycles);
    while (sys.cycle < time_marks[mark] + cycles) @(posedge sys.clk);
  endtask
