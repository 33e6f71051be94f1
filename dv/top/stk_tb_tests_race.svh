// ============================================================================
// stk_tb_tests_race.svh
// Poison record lookup racing a good write
// ============================================================================

// Included in the body of stk_tb_tests.

localparam int unsigned RACE_LINES_PER_CHANNEL = 6;
localparam int unsigned RACE_HITS_MIN = 4;
localparam bit [71:0] RACE_ERASED_LANES = 72'hFF << 16;

// ---- V1: record lookup at RD issue against a good write -----------------------
// Six lines of every channel, each in a bank of its own, are stored poisoned
// by one-byte writes over uncorrectable data, so each WR inserts its line in
// the channel's record. CLEAN then lets eight garbage lanes be committed, and
// from then on only the record marks the lines poison. Port 0 reads each line
// (ID 0x10) and, a varied number of cycles after the AR handshake, writes it
// in full (ID 0x20), so the write is admitted behind the read. Every other
// read follows a read of another row of its bank (ID 0x11), which holds its RD
// back so that longer gaps still find it queued.
//
// The PHY command log of the line decides the expected outcome, because the
// record follows DRAM command order. With the RD first the read must return
// SLVERR and be logged as a record hit, and with the WR first it must return
// the written data. A race is an RD followed by the WR of its line before the
// read data is back at the PHY, and fewer than RACE_HITS_MIN races fail the
// run. Every line must then read back the written data with OKAY.

// Cycle of the first RD or RDA (WR or WRA) to a watched cell, -1 if none
function longint first_column(int unsigned channel, bit write);
  foreach (env.phy.chan[channel].watch_columns[k]) begin
    stk_tb_phy_seen_t seen;
    seen = env.phy.chan[channel].watch_columns[k];
    if (write ? seen.kind inside {K_WR, K_WRA} : seen.kind inside {K_RD, K_RDA}) return seen.cycle;
  end
  return -1;
endfunction

task v1_record_race();
  longint unsigned lines       [$];
  longint unsigned blockers    [$];
  int unsigned     keys        [$];
  stk_tb_elog_t    entries     [$];
  int unsigned     races;
  int unsigned     read_first;
  int unsigned     write_first;
  string           raced_gaps;

  env.bring_up();
  set_backpressure(100, 0);

  // Poisoned lines, each inserted at the WR of its RMW
  for (int i = 0; i < 4 * int'(RACE_LINES_PER_CHANNEL); i++) begin
    int unsigned channel;
    int unsigned place;
    channel = i % 4;
    place = i / 4;
    lines.push_back(line_at(0, channel, place % 4, place / 4, 2, rng.below(16)));
    blockers.push_back(line_at(0, channel, place % 4, place / 4, 5, rng.below(16)));
    keys.push_back(key_of(0, lines[i]));
    env.phy.chan[channel].corrupt(keys[i], 9);
    env.sb.mark_uncorrectable(0, lines[i]);
    env.axi[i%4].push(make_byte_write(i % 4, 0, lines[i]));
  end
  env.quiesce();
  foreach (lines[i]) begin
    if (!env.phy.chan[i%4].stored_poison.exists(keys[i]))
      stk_tb_log::error($sformatf("v1: line 0x%0h not stored poisoned by its byte write", lines[i]));
  end

  // Eight garbage lanes on every channel
  env.apb.write(REG_POISON_CTRL, 32'hF);
  env.apb.expect_read(REG_POISON_STATUS, 32'h0F, 32'hFF, "v1: POISON_STATUS with CLEAN");
  commit_erasure(RACE_ERASED_LANES);
  for (int c = 0; c < 4; c++)
    env.wait_status_clear(ST_ERASURE_PEND + c, 200, "v1: eight-lane commit");
  env.apb.expect_read(REG_STATUS, 32'hF << ST_ERASURE_FULL, 32'hF << ST_ERASURE_FULL,
                      "v1: STATUS.ERASURE_FULL");
  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = RACE_ERASED_LANES;
  elog_drain(entries);
  env.apb.write(REG_ELOG_DROPS, 32'h0);

  races = 0;
  read_first = 0;
  write_first = 0;
  raced_gaps = "";
  foreach (lines[i]) begin
    int unsigned   channel;
    int unsigned   gap;
    bit            held;
    longint        rd_cycle;
    longint        wr_cycle;
    longint        returned;
    bit            raced;
    stk_tb_axi_txn blocker;
    stk_tb_axi_txn read_txn;
    stk_tb_axi_txn write_txn;
    stk_tb_axi_txn check_txn;
    string         what;
    string         shape;

    channel = i % 4;
    held = i % 2;
    gap = held ? 2 * (i / 2) : i / 2;
    shape = "";
    if (held) shape = ", held";
    what = $sformatf("v1 line %0d (ch%0d, gap %0d%s)", i, channel, gap, shape);
    env.phy.chan[channel].watch.delete();
    env.phy.chan[channel].watch_columns.delete();
    env.phy.chan[channel].watch[keys[i]] = 1;

    // Read, then after the gap a full write of the line from another ID
    blocker = null;
    if (held) begin
      blocker = make(0, 0, 0, blockers[i], 0, 0, 8'h11);
      env.axi[0].push(blocker);
    end
    read_txn = make(0, 0, 0, lines[i], 0, 0, 8'h10);
    env.axi[0].push(read_txn);
    for (int n = 0; n < 2000 && read_txn.t_addr < 0; n++) @(env.clock.tick);
    env.clock.wait_cycles(gap);
    write_txn = make(0, 1, 0, lines[i], 0, 0, 8'h20);
    env.axi[0].push(write_txn);
    wait_done(read_txn);
    wait_done(write_txn);
    if (blocker != null) wait_done(blocker);

    // Order of the RD and the WR at the PHY. B comes at admission, so the WR
    // can still be queued here.
    for (int n = 0; n < 2000 && first_column(channel, 1) < 0; n++) @(env.clock.tick);
    rd_cycle = first_column(channel, 0);
    wr_cycle = first_column(channel, 1);
    if (rd_cycle < 0 || wr_cycle < 0) begin
      stk_tb_log::error($sformatf("%s: RD at %0d and WR at %0d, one of them not seen at the PHY",
                                  what, rd_cycle, wr_cycle));
      continue;
    end
    returned = rd_cycle + env.phy.chan[channel].read_latency;
    raced = rd_cycle < wr_cycle && wr_cycle < returned;
    if (raced) begin
      races++;
      raced_gaps = {raced_gaps, $sformatf(" %0d", gap)};
      if (held) raced_gaps = {raced_gaps, "h"};
    end
    stk_tb_log::info($sformatf("%s: RD at %0d, WR at %0d, read data at %0d, race %0d",
                               what, rd_cycle, wr_cycle, returned, raced));

    // Expected read result from the command order
    if (rd_cycle < wr_cycle) begin
      read_first++;
      expect_rresp(read_txn, RESP_SLVERR, {what, " read issued before the write"});
    end else begin
      write_first++;
      expect_rresp(read_txn, RESP_OKAY, {what, " read issued after the write"});
      if (read_txn.rdata.size() != 0 && read_txn.rdata[0] != write_txn.lines[0].data)
        stk_tb_log::error({what, ": read issued after the write returned other data"});
    end

    // A later read returns the written data
    check_txn = make(1, 0, 0, lines[i], 0, 0, 8'h10);
    run_txn(check_txn);
    expect_rresp(check_txn, RESP_OKAY, {what, " read after the write"});
    if (check_txn.rdata.size() != 0 && check_txn.rdata[0] != write_txn.lines[0].data)
      stk_tb_log::error({what, ": read after the write returned other data"});

    // One record hit logged for a read issued first, nothing otherwise
    env.clock.wait_cycles(32);
    elog_drain(entries);
    if (rd_cycle < wr_cycle) begin
      if (entries.size() != 1 || entries[0].addr != elog_addr_of(0, lines[i]) ||
          entries[0].info[1:0] != ECC_POISON || !entries[0].info[4] || entries[0].info[3])
        stk_tb_log::error($sformatf("%s: %0d log entries, expected one record hit at 0x%08h",
                                    what, entries.size(), elog_addr_of(0, lines[i])));
    end else if (entries.size() != 0) begin
      stk_tb_log::error($sformatf("%s: %0d log entries, expected none", what, entries.size()));
    end
    foreach (entries[k]) stk_tb_log::info({what, " log: ", elog_text(entries[k])});
    env.phy.chan[channel].watch.delete();
  end

  stk_tb_log::info($sformatf(
                   "v1: %0d lines, %0d read first, %0d written first, %0d races (gaps%s, h held)",
                   lines.size(),
                   read_first,
                   write_first,
                   races,
                   raced_gaps
                   ));
  if (races < RACE_HITS_MIN)
    stk_tb_log::error($sformatf("v1: %0d races, at least %0d needed", races, RACE_HITS_MIN));
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, "v1: ELOG_DROPS after the races");

  foreach (env.phy.chan[c]) env.phy.chan[c].garbage_lanes = '0;
  commit_erasure('0);
  for (int c = 0; c < 4; c++)
    env.wait_status_clear(ST_ERASURE_PEND + c, 200, "v1: mask removed");
  env.quiesce();
endtask
