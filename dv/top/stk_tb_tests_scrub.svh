// ============================================================================
// stk_tb_tests_scrub.svh
// Patrol scrub, error log and poison record
// ============================================================================

// Included in the body of stk_tb_tests.

typedef struct {
  bit [31:0] addr;
  bit [31:0] info;
} stk_tb_elog_t;

// ---- Helpers -------------------------------------------------------------------

function bit [31:0] elog_addr_of(int unsigned tenant, longint unsigned line);
  stk_tb_phys_t phys;
  phys = env.map.decode_line(tenant, line);
  return {
    6'd0, 2'(phys.channel), 1'b0, 2'(phys.bank_group), 2'(phys.bank), 4'(phys.column), 15'(phys.row)
  };
endfunction

function int unsigned key_of(int unsigned tenant, longint unsigned line);
  stk_tb_phys_t phys;
  phys = env.map.decode_line(tenant, line);
  return stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
endfunction

function int unsigned channel_of(int unsigned tenant, longint unsigned line);
  stk_tb_phys_t phys;
  phys = env.map.decode_line(tenant, line);
  return phys.channel;
endfunction

task scrub_start(int unsigned row_first, int unsigned row_last, int unsigned interval);
  env.apb.write(REG_SCRUB_INTERVAL, interval);
  env.apb.write(REG_SCRUB_RANGE, {1'b0, 15'(row_last), 1'b0, 15'(row_first)});
  env.apb.write(REG_SCRUB_CTRL, 32'h1);
endtask

task read_passes(output int unsigned passes[4]);
  bit [31:0] value;
  for (int c = 0; c < 4; c++) begin
    env.apb.read(REG_SCRUB_PASSES + 4 * c, value);
    passes[c] = value;
  end
endtask

// Waits until every channel has finished 'count' more passes
task wait_passes(int unsigned count, longint limit, string what);
  int unsigned start    [4];
  int unsigned now      [4];
  longint      deadline;
  bit          done;
  read_passes(start);
  deadline = env.clock.cycle + limit;
  do begin
    env.clock.wait_cycles(64);
    read_passes(now);
    done = 1;
    foreach (now[c]) if (now[c] - start[c] < count) done = 0;
  end while (!done && env.clock.cycle < deadline);
  if (!done)
    stk_tb_log::error($sformatf(
                      "%s: scrub passes %0d %0d %0d %0d, started at %0d %0d %0d %0d",
                      what,
                      now[0],
                      now[1],
                      now[2],
                      now[3],
                      start[0],
                      start[1],
                      start[2],
                      start[3]
                      ));
endtask

task elog_drain(output stk_tb_elog_t entries[$]);
  bit [31:0] status;
  entries.delete();
  for (int i = 0; i < int'(ELOG_DEPTH) + 1; i++) begin
    stk_tb_elog_t entry;
    env.apb.read(REG_ELOG_STATUS, status);
    if (!status[8]) begin
      if (status[5:0] != 0)
        stk_tb_log::error($sformatf("ELOG_STATUS holds %0d entries with no head valid", status[5:0]
                          ));
      return;
    end
    env.apb.read(REG_ELOG_ADDR, entry.addr);
    env.apb.read(REG_ELOG_INFO, entry.info);
    env.apb.write(REG_ELOG_POP, 32'h1);
    entries.push_back(entry);
  end
  stk_tb_log::error("error log still holds a head after 33 pops");
endtask

function string elog_text(stk_tb_elog_t entry);
  return $sformatf(
      "ch%0d bg%0d ba%0d row 0x%0h col %0d class %0d missing %0d scrub %0d record %0d",
      entry.addr[25:24],
      entry.addr[22:21],
      entry.addr[20:19],
      entry.addr[14:0],
      entry.addr[18:15],
      entry.info[1:0],
      entry.info[2],
      entry.info[3],
      entry.info[4]
  );
endfunction

task expect_elog_count(int unsigned entries, longint drops, string what);
  env.apb.expect_read(REG_ELOG_STATUS, entries | ((entries != 0) << 8), 32'h13F, {
                      what, " ELOG_STATUS"});
  env.apb.expect_read(REG_ELOG_DROPS, drops, '1, {what, " ELOG_DROPS"});
endtask

// ---- M2: scrub write-back racing a host write ------------------------------------
// A line of row 3 gets one symbol error and the scrubber walks row 3. When
// the PHY model sees the scrub's RD of the line, a port writes the line after
// a random delay, so the write meets the scrub between its read and its
// write-back. A scrub write-back after the host write's WR is an error, and a
// later read must return the host data.

task m2_scrub_race();
  int unsigned races;
  int unsigned write_backs;
  env.bring_up();
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].w_gap_percent  = 0;
  end
  scrub_start(3, 3, 2);
  races = 0;
  write_backs = 0;
  for (int i = 0; i < int'(txns) / 6; i++) begin
    longint unsigned line;
    int unsigned     channel;
    int unsigned     key;
    longint          read_cycle;
    longint          host_cycle;
    longint          scrub_cycle;
    stk_tb_axi_txn   write_txn;
    stk_tb_axi_txn   read_txn;

    channel = i % 4;
    line = line_at(0, channel, rng.below(4), rng.below(4), 3, rng.below(16));
    key = key_of(0, line);
    env.phy.chan[channel].watch.delete();
    env.phy.chan[channel].seen.delete();
    env.phy.chan[channel].watch[key] = 1;
    env.phy.chan[channel].corrupt(key, 1);

    read_cycle = -1;
    for (int n = 0; n < 4000 && read_cycle < 0; n++) begin
      foreach (env.phy.chan[channel].seen[k]) begin
        if (env.phy.chan[channel].seen[k].kind inside {K_RD, K_RDA})
          read_cycle = env.phy.chan[channel].seen[k].cycle;
      end
      @(env.clock.tick);
    end
    if (read_cycle < 0) begin
      stk_tb_log::error($sformatf("m2: no scrub read of line 0x%0h within 4000 cycles", line));
      continue;
    end
    env.clock.wait_cycles(rng.below(24));
    write_txn = make(i % 4, 1, 0, line);
    env.axi[i%4].push(write_txn);
    wait_done(write_txn);
    env.clock.wait_cycles(200);

    // classify the writes of the cell by their data
    host_cycle  = -1;
    scrub_cycle = -1;
    foreach (env.phy.chan[channel].seen[k]) begin
      stk_tb_phy_seen_t seen;
      seen = env.phy.chan[channel].seen[k];
      if (seen.kind != K_WR) continue;
      if (seen.word[DATA_W-1:0] == write_txn.lines[0].data) host_cycle = seen.cycle;
      else if (host_cycle >= 0)
        stk_tb_log::error($sformatf(
                          "m2: line 0x%0h written with other data at %0d after the host write at %0d",
                          line,
                          seen.cycle,
                          host_cycle
                          ));
      else scrub_cycle = seen.cycle;
    end
    if (scrub_cycle >= 0) write_backs++;
    if (scrub_cycle >= 0 && write_txn.t_addr <= scrub_cycle) races++;
    env.phy.chan[channel].watch.delete();

    read_txn = make((i + 1) % 4, 0, 0, line);
    run_txn(read_txn);
    expect_rresp(read_txn, RESP_OKAY, "m2 read after the race");
  end
  env.apb.write(REG_SCRUB_CTRL, 32'h0);
  stk_tb_log::info($sformatf(
                   "m2: %0d scrub write-backs seen, %0d with the host write accepted before the write-back",
                   write_backs,
                   races
                   ));
  if (races == 0) stk_tb_log::error("m2: no iteration raced the scrub write-back");
  env.quiesce();
endtask

// ---- M3: partial write to an uncorrectable line, logged -----------------------------

task m3_partial_uncorrectable();
  stk_tb_axi_txn          txn;
  stk_tb_elog_t           entries [$];
  longint unsigned        line;
  int unsigned            key;
  bit              [31:0] address;
  int unsigned            classes [4];
  env.bring_up();
  line = line_at(0, 2, 1, 3, 2, 9);
  key = key_of(0, line);
  address = elog_addr_of(0, line);
  run_txn(make(0, 1, 0, line));
  env.quiesce();
  expect_elog_count(0, 0, "m3 before");

  env.phy.chan[2].corrupt(key, 9);
  env.sb.mark_uncorrectable(0, line);
  txn = make_byte_write(1, 0, line);
  run_txn(txn);
  if (txn.bresp != RESP_OKAY) stk_tb_log::error("m3: BRESP of the byte write not OKAY");
  env.quiesce();
  if (!env.phy.chan[2].stored_poison.exists(key))
    stk_tb_log::error("m3: merged line not stored with the poison pattern");
  txn = make(2, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "m3 read after the byte write");

  // RMW read uncorrectable, then the read of the stored poison
  elog_drain(entries);
  foreach (classes[k]) classes[k] = 0;
  foreach (entries[k]) begin
    stk_tb_log::info({"m3 log: ", elog_text(entries[k])});
    if (entries[k].addr != address)
      stk_tb_log::error($sformatf(
                        "m3: log address 0x%08h, expected 0x%08h", entries[k].addr, address));
    classes[entries[k].info[1:0]]++;
  end
  if (entries.size() != 2 || classes[ECC_UNCORRECTABLE] != 1 || classes[ECC_POISON] != 1)
    stk_tb_log::error($sformatf(
                      "m3: %0d log entries (%0d uncorrectable, %0d poison), expected one of each",
                      entries.size(),
                      classes[ECC_UNCORRECTABLE],
                      classes[ECC_POISON]
                      ));
  env.quiesce();
endtask

// ---- Scrub correction ----------------------------------------------------------------
// Lines of row 5 get up to four symbol errors. After a scrub pass every one is
// a clean codeword of its data in the stack, every line is a corrected scrub
// entry of the log or a counted drop, and host reads see no error.

task scrub_correct();
  longint unsigned        lines        [  $];
  int unsigned            keys         [  $];
  bit              [31:0] counts_before[  4];
  bit              [31:0] value;
  stk_tb_elog_t           entries      [  $];
  bit                     used         [256];
  bit              [31:0] drops;
  env.bring_up();
  // Every line at its own position in the walk, so the channels, which walk
  // in step, rarely decode two of them in one cycle
  foreach (used[k]) used[k] = 0;
  for (int i = 0; i < 16; i++) begin
    longint unsigned line;
    int unsigned key;
    int unsigned position;
    do position = rng.below(256); while (used[position]);
    used[position] = 1;
    line = line_at(0, i % 4, position / 64, (position / 16) % 4, 5, position % 16);
    key = key_of(0, line);
    lines.push_back(line);
    keys.push_back(key);
    void'(env.sb.find(0, line));
    env.phy.chan[i%4].corrupt(key, rng.range(1, 4));
  end
  expect_elog_count(0, 0, "scrub_correct before");
  scrub_start(5, 5, 2);
  wait_passes(1, 20000, "scrub_correct");
  env.apb.write(REG_SCRUB_CTRL, 32'h0);
  env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_SCRUB_PASS, 1 << IRQ_SCRUB_PASS,
                      "scrub_correct IRQ_STATUS.SCRUB_PASS");

  foreach (lines[k]) begin
    stk_word_t    word;
    stk_tb_lstate state;
    int unsigned  channel;
    channel = channel_of(0, lines[k]);
    word = env.phy.chan[channel].stored(keys[k]);
    state = env.sb.find(0, lines[k]);
    if (!stk_tb_rs::is_codeword(word) || word[DATA_W-1:0] != state.base_data)
      stk_tb_log::error($sformatf("scrub_correct: line 0x%0h not corrected in the stack", lines[k]
                        ));
  end

  // Events of one cycle beyond the one taken are dropped and counted
  env.apb.read(REG_ELOG_DROPS, drops);
  elog_drain(entries);
  if (entries.size() + drops != lines.size() || entries.size() == 0)
    stk_tb_log::error($sformatf(
                      "scrub_correct: %0d log entries and %0d drops for %0d corrected lines",
                      entries.size(),
                      drops,
                      lines.size()
                      ));
  foreach (entries[k]) begin
    bit found;
    found = 0;
    foreach (lines[j]) if (elog_addr_of(0, lines[j]) == entries[k].addr) found = 1;
    if (!found || entries[k].info[1:0] != ECC_CORRECTED || !entries[k].info[3])
      stk_tb_log::error({"scrub_correct: unexpected log entry ", elog_text(entries[k])});
  end

  for (int c = 0; c < 4; c++) env.apb.read(REG_CNT + 'h10 * c, counts_before[c]);
  foreach (lines[k]) begin
    stk_tb_axi_txn txn;
    txn = make(k % 4, 0, 0, lines[k]);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "scrub_correct read after the pass");
  end
  for (int c = 0; c < 4; c++) begin
    env.apb.read(REG_CNT + 'h10 * c, value);
    if (value != counts_before[c])
      stk_tb_log::error($sformatf(
                        "scrub_correct: ch%0d CNT_CORRECTED rose from %0d to %0d on reads of scrubbed lines",
                        c,
                        counts_before[c],
                        value
                        ));
  end
  env.quiesce();
endtask

// ---- R5: erasure-only corrections are not logged -----------------------------------
// Lane 5 is erased and garbage on every channel under streaming reads, so
// nearly every line is corrected inside its erased lane. The log stays empty,
// one uncorrectable line on channel 2 is then logged with its address, and
// finally random errors outside the erased lane overflow the log. Every
// logged-class event is either held or counted as a drop.

task r5_elog();
  longint unsigned        bad_line;
  int unsigned            bad_key;
  stk_tb_axi_txn          txn;
  stk_tb_elog_t           entries  [$];
  longint                 events;
  bit              [31:0] drops;
  env.bring_up();
  fill(0, 0, 1024);
  env.quiesce();
  commit_erasure(72'(1) << 5);
  env.wait_status_clear(ST_ERASURE_PEND, 200, "r5 erasure commit");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = 72'(1) << 5;
  foreach (env.traffic[p]) begin
    env.traffic[p].read_percent = 100;
    env.traffic[p].tenants = '{0};
    env.traffic[p].region_lines = 1024;
    env.traffic[p].outside_percent = 0;
  end
  set_backpressure(100, 0);
  run_traffic(txns);
  env.quiesce();
  foreach (env.phy.chan[c])
    expect_counter(c, 0, env.phy.chan[c].count_corrupted, "r5 CNT_CORRECTED");
  expect_elog_count(0, 0, "r5 after erasure-only corrections");

  // one uncorrectable line on channel 2
  bad_line = line_at(0, 2, 3, 1, 7, 11);
  bad_key  = key_of(0, bad_line);
  env.phy.chan[2].corrupt(bad_key, 9);
  env.sb.mark_uncorrectable(0, bad_line);
  txn = make(0, 0, 0, bad_line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "r5 read of the uncorrectable line");
  elog_drain(entries);
  if (entries.size() != 1 || entries[0].addr != elog_addr_of(
          0, bad_line
      ) || entries[0].info[1:0] != ECC_UNCORRECTABLE) begin
    stk_tb_log::error($sformatf(
                      "r5: %0d log entries, expected the uncorrectable line at 0x%08h",
                      entries.size(),
                      elog_addr_of(
                          0, bad_line
                      )
                      ));
    foreach (entries[k]) stk_tb_log::info({"r5 log: ", elog_text(entries[k])});
  end

  // overflow with errors outside the erased lane on channel 0
  foreach (env.phy.chan[c]) env.phy.chan[c].count_outside = 0;
  env.phy.chan[0].error_percent = 100;
  env.phy.chan[0].error_max = 3;
  foreach (env.traffic[p]) env.traffic[p].region_start = 0;
  run_traffic(txns / 2);
  env.quiesce();
  env.phy.chan[0].error_percent = 0;
  events = 0;
  foreach (env.phy.chan[c]) events += env.phy.chan[c].count_outside;
  env.apb.read(REG_ELOG_DROPS, drops);
  stk_tb_log::info($sformatf("r5: %0d logged-class events, %0d drops counted", events, drops));
  if (events <= ELOG_DEPTH) stk_tb_log::error("r5: too few events to overflow the log");
  expect_elog_count(ELOG_DEPTH, events - ELOG_DEPTH, "r5 after overflow");
  env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_LOG_OVERFLOW, 1 << IRQ_LOG_OVERFLOW,
                      "r5 IRQ_STATUS.LOG_OVERFLOW");
  env.apb.write(REG_ELOG_DROPS, 32'h0);
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, "r5 ELOG_DROPS after a write");
  elog_drain(entries);
  if (entries.size() != ELOG_DEPTH)
    stk_tb_log::error($sformatf("r5: %0d entries popped from a full log", entries.size()));
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = '0;
  commit_erasure('0);
  env.quiesce();
endtask

// ---- Eight-lane erasure commit refused while the poison record is incomplete ------

task erasure8_refused();
  bit [71:0] mask;
  env.bring_up();
  env.apb.expect_read(REG_POISON_STATUS, 0, 32'hFF, "POISON_STATUS after reset");
  mask = 72'hFF << 20;
  env.apb.write(REG_ERASURE_MASK, mask[31:0]);
  env.apb.write(REG_ERASURE_MASK + 4, mask[63:32]);
  env.apb.write(REG_ERASURE_MASK + 8, {24'd0, mask[71:64]});
  env.apb.write(REG_COMMIT, 32'h10, 1);
  env.apb.expect_read(REG_STATUS, 0, 32'hFF0, "STATUS after a refused eight-lane commit");

  // seven lanes are taken, and an eight-lane commit naming it with another is refused whole
  mask = 72'h7F << 20;
  env.apb.write(REG_ERASURE_MASK, mask[31:0]);
  env.apb.write(REG_ERASURE_MASK + 4, mask[63:32]);
  env.apb.write(REG_COMMIT, 32'h10);
  env.wait_status_clear(ST_ERASURE_PEND, 200, "seven-lane commit");
  mask = 72'hFF << 20;
  env.apb.write(REG_ERASURE_MASK + 'h10, mask[31:0]);
  env.apb.write(REG_ERASURE_MASK + 'h14, mask[63:32]);
  env.apb.write(REG_COMMIT, 32'h30, 1);
  env.apb.expect_read(REG_STATUS, 0, 32'hFF0, "STATUS after a refused mixed commit");
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_ERASURE_FULL, "IRQ_STATUS.ERASURE_FULL clear");

  // the seven-lane mask is active: garbage in those lanes still reads good
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = (c == 0) ? 72'h7F << 20 : '0;
  foreach (env.traffic[p]) begin
    env.traffic[p].read_percent = 100;
    env.traffic[p].region_lines = 256;
  end
  run_traffic(txns / 4);
  env.quiesce();
  if (env.sb.count_error_beats != 0)
    stk_tb_log::error("erasure8_refused: SLVERR with seven erased garbage lanes");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = '0;
endtask

// ---- Poison record after a whole scrub pass -------------------------------------------
// Needs a scrub pass over all 2^15 rows of every channel, which is 2^23
// scrub requests per channel at SCRUB_INTERVAL 1.

task poison_record();
  longint unsigned        line;
  int unsigned            key;
  stk_tb_axi_txn          txn;
  bit              [71:0] mask;
  env.max_cycles = 64'd20_000_000;
  env.bring_up();
  line = line_at(0, 1, 2, 2, 4, 6);
  key  = key_of(0, line);
  run_txn(make(0, 1, 0, line));
  env.quiesce();
  env.phy.chan[1].corrupt(key, 9);
  env.sb.mark_uncorrectable(0, line);
  run_txn(make_byte_write(0, 0, line));
  env.quiesce();

  scrub_start(0, 'h7FFF, 1);
  for (int i = 0; i < 20000; i++) begin
    bit [31:0] value;
    env.clock.wait_cycles(1000);
    env.apb.read(REG_POISON_STATUS, value);
    if (value[3:0] == 4'hF) break;
    if (value[7:4] != 0) begin
      stk_tb_log::error($sformatf("poison_record: RECORD_OVERFLOW 0x%0h", value[7:4]));
      break;
    end
  end
  env.apb.expect_read(REG_POISON_STATUS, 32'h0F, 32'hFF, "POISON_STATUS after a whole pass");
  env.apb.write(REG_SCRUB_CTRL, 32'h0);

  // eight erased garbage lanes: the record still makes the line poison
  mask = 72'hFF << 30;
  commit_erasure(mask);
  env.wait_status_clear(ST_ERASURE_PEND, 200, "eight-lane commit with the record complete");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = mask;
  txn = make(1, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "poison_record read at eight erasures");
  txn = make_byte_write(2, 0, line);
  run_txn(txn);
  env.quiesce();
  if (!env.phy.chan[1].stored_poison.exists(key))
    stk_tb_log::error("poison_record: partial write at eight erasures stored the line as good");
  txn = make(3, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "poison_record read after the partial write");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = '0;
  commit_erasure('0);
  env.quiesce();
endtask

// ---- Poison record at eight erasures, record stated complete by software ---------

task poison_record_clean();
  longint unsigned        line;
  int unsigned            key;
  stk_tb_axi_txn          txn;
  bit              [71:0] mask;
  env.bring_up();
  line = line_at(0, 1, 2, 2, 4, 6);
  key  = key_of(0, line);
  run_txn(make(0, 1, 0, line));
  env.quiesce();
  env.phy.chan[1].corrupt(key, 9);
  env.sb.mark_uncorrectable(0, line);
  run_txn(make_byte_write(0, 0, line));
  env.quiesce();

  // Every line was written since reset, so CLEAN may state the record
  // complete without a whole pass, and the partial write above recorded the line
  env.apb.write(REG_POISON_CTRL, 32'h0000_000F);
  env.apb.expect_read(REG_POISON_STATUS, 32'h0F, 32'hFF, "POISON_STATUS with CLEAN");

  // eight erased garbage lanes: the record still makes the line poison
  mask = 72'hFF << 30;
  commit_erasure(mask);
  env.wait_status_clear(ST_ERASURE_PEND, 200, "eight-lane commit with the record complete");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = mask;
  txn = make(1, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "poison_record_clean read at eight erasures");
  txn = make_byte_write(2, 0, line);
  run_txn(txn);
  env.quiesce();
  if (!env.phy.chan[1].stored_poison.exists(key))
    stk_tb_log::error(
        "poison_record_clean: partial write at eight erasures stored the line as good");
  txn = make(3, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, "poison_record_clean read after the partial write");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = '0;
  commit_erasure('0);
  env.quiesce();
endtask

// ---- Poison record checks through the error log -------------------------------------

// Reads one line alone and expects SLVERR and exactly one log entry for it
task read_logged(int unsigned port, longint unsigned line, output stk_tb_elog_t entry,
                 output bit found, input string what);
  stk_tb_axi_txn        txn;
  stk_tb_elog_t         entries [$];
  bit            [31:0] address;
  address = elog_addr_of(0, line);
  env.apb.expect_read(REG_ELOG_STATUS, 0, 32'h13F, {what, " ELOG_STATUS before the read"});
  txn = make(port, 0, 0, line);
  run_txn(txn);
  expect_rresp(txn, RESP_SLVERR, what);
  env.clock.wait_cycles(8);
  elog_drain(entries);
  found = 0;
  if (entries.size() != 1 || entries[0].addr != address) begin
    stk_tb_log::error($sformatf(
                      "%s: %0d log entries for the read of line 0x%0h, expected one at 0x%08h",
                      what,
                      entries.size(),
                      line,
                      address
                      ));
    foreach (entries[k]) stk_tb_log::info({what, " log: ", elog_text(entries[k])});
    return;
  end
  entry = entries[0];
  found = 1;
endtask

// A host read of a poisoned line, logged as poison with the given record bit
task expect_poison_read(int unsigned port, longint unsigned line, bit record, string what);
  stk_tb_elog_t entry;
  bit           found;
  read_logged(port, line, entry, found, what);
  if (!found) return;
  if (entry.info[1:0] != ECC_POISON || entry.info[2] || entry.info[3] || entry.info[4] != record)
    stk_tb_log::error({
                      what,
                      ": logged as ",
                      elog_text(entry),
                      $sformatf(", expected class %0d record %0d", ECC_POISON, record)
                      });
  if (record && entry.info[11:8] != 0)
    stk_tb_log::error($sformatf(
                      "%s: record hit logged with %0d errors, expected 0", what, entry.info[11:8]));
endtask

task write_erasure_mask(int unsigned channel, bit [71:0] mask);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel, mask[31:0]);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel + 4, mask[63:32]);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel + 8, {24'd0, mask[71:64]});
endtask

// The specification does not say whether a CLEAN write to an overflowed
// channel gets PSLVERR, so this access leaves PSLVERR unchecked.
task write_poison_ctrl_unchecked(bit [31:0] value);
  stk_tb_apb_op op;
  op = new();
  op.write = 1;
  op.addr = REG_POISON_CTRL;
  op.wdata = value;
  env.apb.access(op);
  stk_tb_log::info($sformatf("POISON_CTRL write 0x%08h, PSLVERR %0d", value, op.slverr));
endtask

// ---- Poison record overflow ---------------------------------------------------------
// Seventeen uncorrectable lines of channel 2 are written back poisoned by
// one-byte writes, one at a time, so the seventeenth insert finds the record
// full. The overflow outcomes are checked, then a reset.

localparam int unsigned RECORD_LINES = 16;

task poison_record_overflow();
  localparam int unsigned CHANNEL = 2;
  localparam int unsigned OTHER_CHANNEL = 0;
  longint unsigned        lines         [$];
  int unsigned            keys          [$];
  stk_tb_axi_txn          txn;
  stk_tb_elog_t           entries       [$];
  bit              [31:0] overflowed;
  bit              [71:0] mask;
  int unsigned            uncorrectable;

  env.bring_up();
  env.apb.write(REG_IRQ_ENABLE, 1 << IRQ_RECORD_OVERFLOW);
  env.apb.write(REG_POISON_CTRL, 32'hF);
  env.apb.expect_read(REG_POISON_STATUS, 32'h0F, 32'hFF, "overflow: POISON_STATUS with CLEAN");

  // Lines in rows 3 and 4 of channel 2, each in its own bank or column
  for (int i = 0; i <= int'(RECORD_LINES); i++) begin
    longint unsigned line;
    line = line_at(0, CHANNEL, i % 4, (i / 4) % 4, 3 + i / 16, i % 16);
    lines.push_back(line);
    keys.push_back(key_of(0, line));
    env.phy.chan[CHANNEL].corrupt(keys[i], 9);
    env.sb.mark_uncorrectable(0, line);
  end

  // Inserts, one RMW at a time
  foreach (lines[i]) begin
    if (i == int'(RECORD_LINES)) begin
      env.apb.expect_read(REG_POISON_STATUS, 32'h0F, 32'hFF,
                          "overflow: POISON_STATUS with 16 lines recorded");
      env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_RECORD_OVERFLOW,
                          "overflow: IRQ_STATUS.RECORD_OVERFLOW before the overflow");
      if (env.irq !== 1'b0) stk_tb_log::error("overflow: irq_o high before the overflow");
    end
    txn = make_byte_write(i % 4, 0, lines[i]);
    run_txn(txn);
    if (txn.bresp != RESP_OKAY) stk_tb_log::error("overflow: BRESP of a byte write not OKAY");
    env.quiesce();
    if (!env.phy.chan[CHANNEL].stored_poison.exists(keys[i]))
      stk_tb_log::error($sformatf("overflow: line 0x%0h not stored poisoned", lines[i]));
  end

  // Overflow outcomes
  overflowed = (32'hF & ~(32'h1 << CHANNEL)) | (32'h10 << CHANNEL);
  env.apb.expect_read(REG_POISON_STATUS, overflowed, 32'hFF, "overflow: POISON_STATUS");
  env.apb.expect_read(REG_POISON_CTRL, overflowed & 32'hF, 32'hF, "overflow: POISON_CTRL.CLEAN");
  env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_RECORD_OVERFLOW, 1 << IRQ_RECORD_OVERFLOW,
                      "overflow: IRQ_STATUS.RECORD_OVERFLOW");
  if (env.irq !== 1'b1) stk_tb_log::error("overflow: irq_o low with RECORD_OVERFLOW set");
  elog_drain(entries);
  uncorrectable = 0;
  foreach (entries[k]) if (entries[k].info[1:0] == ECC_UNCORRECTABLE) uncorrectable++;
  if (entries.size() != lines.size() || uncorrectable != lines.size())
    stk_tb_log::error($sformatf(
                      "overflow: %0d log entries (%0d uncorrectable) for %0d RMW reads",
                      entries.size(),
                      uncorrectable,
                      lines.size()
                      ));
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, "overflow: ELOG_DROPS");

  // RECORD_OVERFLOW is a level, so clearing its interrupt bit leaves it clear
  env.apb.write(REG_IRQ_STATUS, 1 << IRQ_RECORD_OVERFLOW);
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_RECORD_OVERFLOW,
                      "overflow: IRQ_STATUS.RECORD_OVERFLOW after a clear");
  write_poison_ctrl_unchecked(32'hF);
  env.apb.expect_read(REG_POISON_CTRL, overflowed & 32'hF, 32'hF,
                      "overflow: POISON_CTRL.CLEAN written again");
  env.apb.expect_read(REG_POISON_STATUS, overflowed, 32'hFF,
                      "overflow: POISON_STATUS after CLEAN written again");

  // Eight-lane commits: refused on channel 2 alone and together with channel
  // 0, taken on channel 0 alone
  mask = 72'hFF << 30;
  write_erasure_mask(CHANNEL, mask);
  write_erasure_mask(OTHER_CHANNEL, mask);
  env.apb.write(REG_COMMIT, 32'h10 << CHANNEL, 1);
  env.apb.expect_read(REG_STATUS, 0, 32'hFF0, "overflow: STATUS after a refused commit");
  env.apb.write(REG_COMMIT, (32'h10 << CHANNEL) | (32'h10 << OTHER_CHANNEL), 1);
  env.apb.expect_read(REG_STATUS, 0, 32'hFF0, "overflow: STATUS after a refused mixed commit");
  env.apb.write(REG_COMMIT, 32'h10 << OTHER_CHANNEL);
  env.wait_status_clear(ST_ERASURE_PEND + OTHER_CHANNEL, 200,
                        "overflow: eight-lane commit of channel 0");
  env.apb.expect_read(REG_STATUS, 1 << (ST_ERASURE_FULL + OTHER_CHANNEL), 32'hFF0,
                      "overflow: STATUS.ERASURE_FULL of channel 0 only");
  write_erasure_mask(OTHER_CHANNEL, '0);
  write_erasure_mask(CHANNEL, '0);
  env.apb.write(REG_COMMIT, (32'h10 << CHANNEL) | (32'h10 << OTHER_CHANNEL));
  env.wait_status_clear(ST_ERASURE_PEND + OTHER_CHANNEL, 200, "overflow: erasure masks removed");
  env.apb.expect_read(REG_STATUS, 0, 32'hFF0, "overflow: STATUS after the masks are removed");

  // Every line still reads as poison, the last one from its check bytes
  foreach (lines[i])
    expect_poison_read((i + 1) % 4, lines[i], i < int'(RECORD_LINES), $sformatf(
                       "overflow: read of poisoned line %0d", i));

  // A second lost insert leaves the interrupt bit clear
  txn = make_byte_write(1, 0, lines[RECORD_LINES]);
  run_txn(txn);
  env.quiesce();
  if (!env.phy.chan[CHANNEL].stored_poison.exists(keys[RECORD_LINES]))
    stk_tb_log::error("overflow: line 16 not stored poisoned after a second byte write");
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_RECORD_OVERFLOW,
                      "overflow: IRQ_STATUS.RECORD_OVERFLOW after a second lost insert");
  if (env.irq !== 1'b0) stk_tb_log::error("overflow: irq_o high after a second lost insert");
  elog_drain(entries);
  expect_poison_read(2, lines[RECORD_LINES], 0, "overflow: read after a second lost insert");

  // A good write frees a place, and the next insert is kept
  run_txn(make(0, 1, 0, lines[0]));
  env.quiesce();
  txn = make(3, 0, 0, lines[0]);
  run_txn(txn);
  expect_rresp(txn, RESP_OKAY, "overflow: read after a full write");
  run_txn(make_byte_write(1, 0, lines[RECORD_LINES]));
  env.quiesce();
  elog_drain(entries);
  expect_poison_read(2, lines[RECORD_LINES], 1, "overflow: read after an insert into a free place");
  env.apb.expect_read(REG_POISON_STATUS, overflowed, 32'hFF,
                      "overflow: POISON_STATUS after a place was freed");
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, "overflow: ELOG_DROPS after the reads");

  // After a reset the record is empty and the overflow is gone
  stk_tb_log::info("overflow: reset");
  env.reset(10);
  env.bring_up();
  env.apb.expect_read(REG_POISON_STATUS, 0, 32'hFF, "overflow: POISON_STATUS after reset");
  env.apb.expect_read(REG_POISON_CTRL, 0, 32'hF, "overflow: POISON_CTRL after reset");
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_RECORD_OVERFLOW,
                      "overflow: IRQ_STATUS.RECORD_OVERFLOW after reset");
  expect_elog_count(0, 0, "overflow: after reset");
  for (int i = 1; i <= int'(RECORD_LINES); i++)
    expect_poison_read(i % 4, lines[i], 0, $sformatf("overflow: read of line %0d after reset", i));
  txn = make(0, 0, 0, lines[0]);
  run_txn(txn);
  expect_rresp(txn, RESP_OKAY, "overflow: read of the rewritten line after reset");

  // CLEAN is taken again, and so is an eight-lane commit of channel 2
  env.apb.write(REG_POISON_CTRL, 32'h1 << CHANNEL);
  env.apb.expect_read(REG_POISON_STATUS, 32'h1 << CHANNEL, 32'hFF,
                      "overflow: POISON_STATUS with CLEAN after reset");
  write_erasure_mask(CHANNEL, mask);
  env.apb.write(REG_COMMIT, 32'h10 << CHANNEL);
  env.wait_status_clear(ST_ERASURE_PEND + CHANNEL, 200, "overflow: eight-lane commit after reset");
  env.apb.expect_read(REG_STATUS, 1 << (ST_ERASURE_FULL + CHANNEL), 32'hFF0,
                      "overflow: STATUS.ERASURE_FULL of channel 2 after reset");
  write_erasure_mask(CHANNEL, '0);
  env.apb.write(REG_COMMIT, 32'h10 << CHANNEL);
  env.wait_status_clear(ST_ERASURE_PEND + CHANNEL, 200, "overflow: mask removed after reset");
  env.quiesce();
endtask

// ---- Scrub results entered in the poison record --------------------------------------
// CHANNEL 1 holds, in row 6, a line poisoned before a reset (so not in the
// record) and a line made uncorrectable in the stack. One scrub pass of row 6
// must log both, write neither back and insert both, which the record bit of
// later host reads and of a second pass shows. Both lines sit in bank groups
// 2 and 3, past the lines a pass can start on before the scrubber is stopped.

task poison_record_scrub();
  localparam int unsigned CHANNEL = 1;
  localparam int unsigned ROW = 6;
  longint unsigned        poisoned;
  longint unsigned        broken;
  int unsigned            poisoned_key;
  int unsigned            broken_key;
  stk_word_t              poisoned_word;
  stk_word_t              broken_word;
  stk_tb_axi_txn          txn;
  stk_tb_elog_t           entries          [$];
  stk_tb_elog_t           entry;
  bit                     found;
  bit              [71:0] mask;
  int unsigned            reads            [int unsigned];
  bit              [31:0] poisoned_address;
  bit              [31:0] broken_address;

  env.bring_up();
  poisoned = line_at(0, CHANNEL, 2, 1, ROW, 5);
  broken = line_at(0, CHANNEL, 3, 2, ROW, 12);
  poisoned_key = key_of(0, poisoned);
  broken_key = key_of(0, broken);
  poisoned_address = elog_addr_of(0, poisoned);
  broken_address = elog_addr_of(0, broken);

  // Poisoned by a partial write, then a reset empties the record
  env.phy.chan[CHANNEL].corrupt(poisoned_key, 9);
  env.sb.mark_uncorrectable(0, poisoned);
  txn = make_byte_write(0, 0, poisoned);
  run_txn(txn);
  env.quiesce();
  if (!env.phy.chan[CHANNEL].stored_poison.exists(poisoned_key))
    stk_tb_log::error("scrub insert: line not stored poisoned by the byte write");
  env.reset(10);
  env.bring_up();
  expect_elog_count(0, 0, "scrub insert: after reset");
  env.phy.chan[CHANNEL].corrupt(broken_key, 9);
  env.sb.mark_uncorrectable(0, broken);

  // Host reads find the poison in the check bytes and insert nothing
  expect_poison_read(1, poisoned, 0, "scrub insert: first read before the pass");
  expect_poison_read(2, poisoned, 0, "scrub insert: second read before the pass");
  read_logged(3, broken, entry, found,
              "scrub insert: read of the uncorrectable line before the pass");
  if (found && (entry.info[1:0] != ECC_UNCORRECTABLE || entry.info[4]))
    stk_tb_log::error({"scrub insert: uncorrectable line logged as ", elog_text(entry)});

  // First pass: both lines logged as scrub results, neither written back
  poisoned_word = env.phy.chan[CHANNEL].stored(poisoned_key);
  broken_word   = env.phy.chan[CHANNEL].stored(broken_key);
  env.phy.chan[CHANNEL].seen.delete();
  env.phy.chan[CHANNEL].watch.delete();
  env.phy.chan[CHANNEL].watch[poisoned_key] = 1;
  env.phy.chan[CHANNEL].watch[broken_key]   = 1;
  scrub_start(ROW, ROW, 2);
  wait_passes(1, 20000, "scrub insert: first pass");
  env.apb.write(REG_SCRUB_CTRL, 32'h0);
  env.clock.wait_cycles(200);
  env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_SCRUB_PASS, 1 << IRQ_SCRUB_PASS,
                      "scrub insert: IRQ_STATUS.SCRUB_PASS");
  env.apb.expect_read(REG_POISON_STATUS, 0, 32'hFF,
                      "scrub insert: POISON_STATUS after a pass over one row");
  reads.delete();
  foreach (env.phy.chan[CHANNEL].seen[k]) begin
    stk_tb_phy_seen_t seen;
    seen = env.phy.chan[CHANNEL].seen[k];
    if (seen.kind inside {K_RD, K_RDA}) begin
      if (!reads.exists(seen.key)) reads[seen.key] = 0;
      reads[seen.key]++;
    end else begin
      stk_tb_log::error(
          $sformatf(
          "scrub insert: key 0x%0h written at cycle %0d during the pass", seen.key, seen.cycle));
    end
  end
  if (!reads.exists(poisoned_key) || !reads.exists(broken_key))
    stk_tb_log::error("scrub insert: the pass did not read both lines");
  if (env.phy.chan[CHANNEL].memory[poisoned_key] != poisoned_word)
    stk_tb_log::error("scrub insert: the poisoned line changed in the stack during the pass");
  if (env.phy.chan[CHANNEL].memory[broken_key] != broken_word)
    stk_tb_log::error("scrub insert: the uncorrectable line changed in the stack during the pass");
  elog_drain(entries);
  if (entries.size() != 2)
    stk_tb_log::error(
        $sformatf("scrub insert: %0d log entries after the first pass, expected 2", entries.size()
        ));
  foreach (entries[k]) begin
    bit expected;
    stk_tb_log::info({"scrub insert, first pass: ", elog_text(entries[k])});
    expected = entries[k].info[3] && !entries[k].info[4] && !entries[k].info[2] &&
        ((entries[k].addr == poisoned_address && entries[k].info[1:0] == ECC_POISON) ||
         (entries[k].addr == broken_address && entries[k].info[1:0] == ECC_UNCORRECTABLE));
    if (!expected)
      stk_tb_log::error({"scrub insert: unexpected log entry ", elog_text(entries[k])});
  end
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, "scrub insert: ELOG_DROPS after the first pass");

  // Host reads now hit the record
  expect_poison_read(0, poisoned, 1, "scrub insert: read of the poisoned line after the pass");
  expect_poison_read(1, broken, 1, "scrub insert: read of the uncorrectable line after the pass");

  // Second pass from the first line: both are record hits
  env.phy.chan[CHANNEL].seen.delete();
  env.apb.write(REG_SCRUB_RANGE, {1'b0, 15'(ROW + 1), 1'b0, 15'(ROW + 1)});
  scrub_start(ROW, ROW, 2);
  wait_passes(1, 20000, "scrub insert: second pass");
  env.apb.write(REG_SCRUB_CTRL, 32'h0);
  env.clock.wait_cycles(200);
  foreach (env.phy.chan[CHANNEL].seen[k]) begin
    if (!(env.phy.chan[CHANNEL].seen[k].kind inside {K_RD, K_RDA}))
      stk_tb_log::error("scrub insert: a recorded line was written during the second pass");
  end
  elog_drain(entries);
  if (entries.size() != 2)
    stk_tb_log::error(
        $sformatf("scrub insert: %0d log entries after the second pass, expected 2", entries.size()
        ));
  foreach (entries[k]) begin
    stk_tb_log::info({"scrub insert, second pass: ", elog_text(entries[k])});
    if (entries[k].info[1:0] != ECC_POISON || !entries[k].info[3] || !entries[k].info[4] ||
        !(entries[k].addr inside {poisoned_address, broken_address}))
      stk_tb_log::error({"scrub insert: unexpected log entry ", elog_text(entries[k])});
  end
  env.phy.chan[CHANNEL].watch.delete();

  // At eight erased garbage lanes only the record keeps both lines poison
  env.apb.write(REG_POISON_CTRL, 32'hF);
  mask = 72'hFF << 40;
  commit_erasure(mask);
  for (int c = 0; c < 4; c++)
    env.wait_status_clear(ST_ERASURE_PEND + c, 200, "scrub insert: eight-lane commit");
  env.phy.chan[CHANNEL].garbage_lanes = mask;
  expect_poison_read(2, poisoned, 1, "scrub insert: read of the poisoned line at eight erasures");
  expect_poison_read(3, broken, 1,
                     "scrub insert: read of the uncorrectable line at eight erasures");
  env.phy.chan[CHANNEL].garbage_lanes = '0;
  commit_erasure('0);
  for (int c = 0; c < 4; c++)
    env.wait_status_clear(ST_ERASURE_PEND + c, 200, "scrub insert: mask removed");
  env.quiesce();
endtask
