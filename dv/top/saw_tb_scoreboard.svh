// =============================================================================
// saw_tb_scoreboard.svh : completion record checker
// =============================================================================

typedef struct {
  string name;
  int    word;
  int    lsb;
  int    width;
} saw_tb_field_t;

// A record is required, optional, or forbidden (an aborted job's record)
typedef enum int {
  EXPECT_OPTIONAL  = 0,
  EXPECT_REQUIRED  = 1,
  EXPECT_FORBIDDEN = 2,
  EXPECT_ALTERNATE = 3
} saw_tb_expect_e;

typedef struct {
  int             site;
  saw_tb_expect_e required;
  bit             seen;
  record_t        value;
  record_t        mask;
} saw_tb_expect_t;

typedef struct {
  int              site;
  word_t           tag;
  word_t           ready_cycle;
  word_t           done_cycle;
  int unsigned     pulses;
  longint unsigned posted;
  word_t           word0;
} saw_tb_job_t;

// Every record received, with the cycle its write completed
typedef struct {
  int              site;
  word_t           word0;
  longint unsigned posted;
} saw_tb_posted_t;

// Tag and index of every record received, for comparing two runs
typedef struct {
  int              site;
  word_t           word0;
  word_t           tag;
  word_t           word5;
  word_t           word6;
  longint unsigned posted;
} saw_tb_logged_t;

class saw_tb_scoreboard;

  saw_tb_expect_t expected[$];
  int lookup[string];
  int next_index[string];
  bit job_closed[string];
  longint last_seq[string];
  saw_tb_job_t jobs[$];
  saw_tb_posted_t posted_log[$];
  saw_tb_logged_t record_log[$];
  int dump_fd;
  int cycles_fd;
  int unsigned received;

  // Pulse records that may come from either template, chosen by GEN
  saw_tb_expect_t alternates[string][$];

  function automatic void fields_of(input word_t word0, output saw_tb_field_t table_out[$]);
    table_out = {};
    table_out.push_back('{"TYPE", 0, 0, 8});
    table_out.push_back('{"CTX", 0, 8, 5});
    if (word0[7:0] == REC_JOB) begin
      table_out.push_back('{"STATUS", 0, 16, 8});
      table_out.push_back('{"RT_OVERRUN", 0, 24, 1});
      table_out.push_back('{"WINDOW_SKIPPED", 0, 25, 1});
      table_out.push_back('{"RT", 0, 26, 1});
      table_out.push_back('{"TAG", 1, 0, 32});
      table_out.push_back('{"DONE", 2, 0, 16});
      table_out.push_back('{"PASSED", 2, 16, 16});
      table_out.push_back('{"FAILED", 3, 0, 16});
      table_out.push_back('{"INVALID", 3, 16, 16});
      table_out.push_back('{"READY_CYCLE", 4, 0, 32});
      table_out.push_back('{"DONE_CYCLE", 5, 0, 32});
      table_out.push_back('{"OVERRUNS", 6, 0, 16});
    end else begin
      table_out.push_back('{"GEN", 0, 16, 8});
      table_out.push_back('{"VALID", 0, 24, 1});
      table_out.push_back('{"EDGE", 0, 25, 1});
      table_out.push_back('{"PASS", 0, 26, 1});
      table_out.push_back('{"MODE", 0, 27, 1});
      table_out.push_back('{"TAG", 1, 0, 32});
      table_out.push_back('{"TS_LO", 2, 0, 32});
      table_out.push_back('{"TS_HI", 3, 0, 32});
      table_out.push_back('{"RHO", 4, 0, 16});
      table_out.push_back('{"RHO_SIDE", 4, 16, 16});
      table_out.push_back('{"RHO2", 5, 0, 31});
      table_out.push_back('{"LAG", 6, 0, 8});
      table_out.push_back('{"PHASE", 6, 8, 4});
      table_out.push_back('{"INDEX", 6, 16, 16});
      table_out.push_back('{"SEQ", 7, 0, 31});
    end
    table_out.push_back('{"PHASE_BIT", 7, 31, 1});
  endfunction

  function automatic word_t field_mask(saw_tb_field_t field);
    return (field.width == 32) ? '1 : ((word_t'(1) << field.width) - 1) << field.lsb;
  endfunction

  function automatic string describe(record_t words);
    saw_tb_field_t table_of[$];
    string text;
    fields_of(words[0], table_of);
    text = "";
    foreach (table_of[i]) begin
      text = {
        text,
        $sformatf(
            " %s=%0h",
            table_of[i].name,
            (words[table_of[i].word] & field_mask(
                table_of[i]
            )) >> table_of[i].lsb
        )
      };
    end
    return text;
  endfunction

  function automatic string key_of(int site, record_t words);
    if (words[0][7:0] == REC_PULSE) begin
      return $sformatf("%0d:P:%0d:%h:%0d", site, words[0][12:8], words[1], words[6][31:16]);
    end
    return $sformatf("%0d:J:%0d:%h", site, words[0][12:8], words[1]);
  endfunction

  function automatic string job_of(int site, record_t words);
    return $sformatf("%0d:%0d:%h", site, words[0][12:8], words[1]);
  endfunction

  // First line: count; then per record: site required w0..w7 mask0..mask7
  function automatic void load(string file);
    int fd;
    int rc;
    int unsigned count;
    saw_tb_expect_t entry;
    record_t words;
    string key;

    fd = $fopen(file, "r");
    if (fd == 0) begin
      check_fail($sformatf("cannot open expected records %s", file));
      return;
    end
    rc = $fscanf(fd, "%d", count);
    for (int unsigned n = 0; n < count; n++) begin
      int required;
      rc = $fscanf(fd, "%d %d", entry.site, required);
      entry.required = saw_tb_expect_e'(required);
      for (int i = 0; i < 8; i++) rc += $fscanf(fd, "%h", entry.value[i]);
      for (int i = 0; i < 8; i++) rc += $fscanf(fd, "%h", entry.mask[i]);
      if (rc != 18) begin
        check_fail($sformatf("bad expected record %0d in %s", n, file));
        break;
      end
      entry.seen = 0;
      words = entry.value;
      key = key_of(entry.site, words);
      if (entry.required == EXPECT_ALTERNATE) begin
        alternates[key].push_back(entry);
        continue;
      end
      if (lookup.exists(key)) check_fail($sformatf("expected record %s listed twice", key));
      lookup[key] = expected.size();
      expected.push_back(entry);
    end
    $fclose(fd);
  endfunction

  function automatic void open_dump(string file, string cycles_file);
    dump_fd   = $fopen(file, "w");
    cycles_fd = $fopen(cycles_file, "w");
  endfunction

  function automatic void close_dump();
    if (dump_fd != 0) $fclose(dump_fd);
    if (cycles_fd != 0) $fclose(cycles_fd);
    dump_fd   = 0;
    cycles_fd = 0;
  endfunction

  // Forget the order state of earlier traffic, as after a global reset
  function automatic void restart();
    next_index.delete();
    job_closed.delete();
    last_seq.delete();
  endfunction

  function automatic void restart_site(int site);
    string prefix;
    prefix = $sformatf("%0d:", site);
    foreach (next_index[key]) begin
      if (key.substr(0, prefix.len() - 1) == prefix) next_index.delete(key);
    end
    foreach (job_closed[key]) begin
      if (key.substr(0, prefix.len() - 1) == prefix) job_closed.delete(key);
    end
    foreach (last_seq[key]) begin
      if (key.substr(0, prefix.len() - 1) == prefix) last_seq.delete(key);
    end
  endfunction

  function automatic void receive(int site, record_t words, longint unsigned posted,
                                  longint unsigned offered = 0, int unsigned open_writes = 0);
    string key;
    string job;
    string context_key;
    string diff;
    saw_tb_field_t table_of[$];
    saw_tb_expect_t entry;
    saw_tb_job_t log_entry;
    word_t used[8];
    word_t mask;
    int index;

    received++;
    posted_log.push_back('{site, words[0], posted});
    record_log.push_back('{site, words[0], words[1], words[5], words[6], posted});
    if (dump_fd != 0) begin
      $fwrite(dump_fd, "%0d", site);
      foreach (words[i]) $fwrite(dump_fd, " %08h", words[i]);
      $fwrite(dump_fd, "\n");
    end
    if (cycles_fd != 0) begin
      $fwrite(cycles_fd, "%0d", site);
      foreach (words[i]) $fwrite(cycles_fd, " %08h", words[i]);
      $fwrite(cycles_fd, " %0d %0d %0d\n", offered, open_writes, posted);
    end

    key = key_of(site, words);
    job = job_of(site, words);
    context_key = $sformatf("%0d:%0d", site, words[0][12:8]);

    // Order within a job and a context
    if (words[0][7:0] == REC_PULSE) begin
      if (job_closed.exists(job))
        check_fail($sformatf("pulse record %s after its job record", key));
      if (!next_index.exists(job)) next_index[job] = 0;
      if (int'(words[6][31:16]) != next_index[job]) begin
        check_fail($sformatf(
                   "pulse record %s out of order, expected index %0d", key, next_index[job]));
      end
      next_index[job] = int'(words[6][31:16]) + 1;
      if (last_seq.exists(context_key) && longint'(words[7][30:0]) <= last_seq[context_key]) begin
        check_fail($sformatf("pulse record %s breaks the window order of its context", key));
      end
      last_seq[context_key] = longint'(words[7][30:0]);
    end else if (words[0][7:0] == REC_JOB) begin
      job_closed[job] = 1;
    end

    if (!lookup.exists(key)) begin
      check_fail($sformatf("unexpected record site %0d:%s", site, describe(words)));
      return;
    end
    index = lookup[key];
    entry = expected[index];
    if (alternates.exists(key) && words[0][23:16] != entry.value[0][23:16]) begin
      foreach (alternates[key][i]) begin
        if (alternates[key][i].value[0][23:16] == words[0][23:16]) begin
          entry.value = alternates[key][i].value;
          entry.mask  = alternates[key][i].mask;
        end
      end
    end
    if (entry.seen) begin
      check_fail($sformatf("duplicate record site %0d:%s", site, describe(words)));
      return;
    end
    expected[index].seen = 1;
    if (entry.required == EXPECT_FORBIDDEN) begin
      check_fail($sformatf("record of an aborted job site %0d:%s", site, describe(words)));
      return;
    end

    // Field by field
    fields_of(words[0], table_of);
    used = '{default: '0};
    diff = "";
    foreach (table_of[i]) begin
      mask = field_mask(table_of[i]) & entry.mask[table_of[i].word];
      used[table_of[i].word] |= field_mask(table_of[i]);
      if (((words[table_of[i].word] ^ entry.value[table_of[i].word]) & mask) != 0) begin
        diff = {
          diff,
          $sformatf(
              " %s expected %0h seen %0h",
              table_of[i].name,
              (entry.value[table_of[i].word] & field_mask(
                  table_of[i]
              )) >> table_of[i].lsb,
              (words[table_of[i].word] & field_mask(
                  table_of[i]
              )) >> table_of[i].lsb
          )
        };
      end
    end
    foreach (used[i]) begin
      if ((words[i] & ~used[i]) != 0) begin
        diff = {diff, $sformatf(" reserved bits of w%0d seen %08h", i, words[i] & ~used[i])};
      end
    end

    // Cycle stamps of a job record
    if (words[0][7:0] == REC_JOB && words[0][23:16] != JOB_BAD_DESC) begin
      if (words[5] - words[4] > 32'h8000_0000) begin
        diff = {diff, $sformatf(" DONE_CYCLE %0d before READY_CYCLE %0d", words[5], words[4])};
      end
      if (longint'(words[5]) > posted + 2) begin
        diff = {
          diff, $sformatf(" DONE_CYCLE %0d after the record was written at %0d", words[5], posted)
        };
      end
      log_entry.site = site;
      log_entry.tag = words[1];
      log_entry.ready_cycle = words[4];
      log_entry.done_cycle = words[5];
      log_entry.pulses = int'(words[2][15:0]);
      log_entry.posted = posted;
      log_entry.word0 = words[0];
      jobs.push_back(log_entry);
    end

    if (diff == "") begin
      check_pass();
    end else begin
      check_fail($sformatf("record %s:%s", key, diff));
    end
  endfunction

  function automatic int unsigned missing_tag(word_t mask, word_t value);
    int unsigned count;
    count = 0;
    foreach (expected[i]) begin
      if (expected[i].required == EXPECT_REQUIRED && !expected[i].seen &&
          (expected[i].value[1] & mask) == value)
        count++;
    end
    return count;
  endfunction

  function automatic int unsigned missing();
    int unsigned count;
    count = 0;
    foreach (expected[i]) begin
      if (expected[i].required == EXPECT_REQUIRED && !expected[i].seen) count++;
    end
    return count;
  endfunction

  function automatic void report_missing();
    foreach (expected[i]) begin
      if (expected[i].required == EXPECT_REQUIRED && !expected[i].seen) begin
        check_fail($sformatf(
                   "missing record site %0d:%s", expected[i].site, describe(expected[i].value)));
      end
    end
  endfunction

endclass
