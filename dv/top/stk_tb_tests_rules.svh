// ============================================================================
// stk_tb_tests_rules.svh
// Map settle, init start, ID tenants, erasure commits, straddles
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

function stk_tb_apb_op apb_op(bit write, int unsigned addr, bit [31:0] data = 0);
  stk_tb_apb_op op;
  op = new();
  op.write = write;
  op.addr  = addr;
  op.wdata = data;
  return op;
endfunction

task wait_op(stk_tb_apb_op op);
  while (!op.done) @(env.clock.tick);
endtask

// ---- map_settle: MAP_CONFLICT and closed ports after a map write ---------------
// Every map register is written with the value it already holds, with no
// request outstanding. Two STATUS reads follow, back to back, and each
// returns STATUS as it stood in its setup phase. The first round samples
// W + 1 and W + 3, and the second starts one cycle later and samples W + 2
// and W + 4, so both settle cycles and both cycles after it are seen. An AR
// or AW is presented from cycle W + 1, so a port that opens before the
// settle ends takes it in W + 1 or W + 2.

task map_settle();
  int unsigned       addrs    [$];
  bit          [31:0] values  [$];
  int unsigned       earliest;
  env.bring_up();
  fill(0, 0, 64);
  env.quiesce();
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
    env.axi[p].w_gap_percent  = 0;
  end

  addrs.push_back(REG_MAP_COLUMN);
  values.push_back({16'd0, 4'(env.setup.col_sel[3]), 4'(env.setup.col_sel[2]),
                    4'(env.setup.col_sel[1]), 4'(env.setup.col_sel[0])});
  addrs.push_back(REG_MAP_CHANNEL);
  values.push_back({24'd0, 4'(env.setup.channel_sel[1]), 4'(env.setup.channel_sel[0])});
  addrs.push_back(REG_MAP_BG);
  values.push_back({24'd0, 4'(env.setup.bank_group_sel[1]), 4'(env.setup.bank_group_sel[0])});
  addrs.push_back(REG_MAP_BANK);
  values.push_back({24'd0, 4'(env.setup.bank_sel[1]), 4'(env.setup.bank_sel[0])});
  addrs.push_back(REG_MAP_CTRL);
  values.push_back(32'(env.setup.xor_en));
  for (int t = 0; t < 2; t++) begin
    longint unsigned byte_address;
    byte_address = env.setup.tenant[t].base_byte();
    addrs.push_back('h20 * t + REG_WIN_BASE_LO);
    values.push_back(byte_address[31:0]);
    addrs.push_back('h20 * t + REG_WIN_BASE_HI);
    values.push_back(32'(byte_address[39:32]));
    addrs.push_back('h20 * t + REG_WIN_SIZE);
    values.push_back(env.setup.tenant[t].log2);
    addrs.push_back('h20 * t + REG_CONFINE);
    values.push_back(env.setup.confine_reg(t));
    addrs.push_back('h20 * t + REG_ROW_BASE);
    values.push_back(env.setup.tenant[t].row_base);
    addrs.push_back('h20 * t + REG_WIN_CTRL);
    values.push_back(32'(env.setup.tenant[t].enable));
  end
  for (int p = 0; p < 4; p++) begin
    addrs.push_back(REG_PORT_CFG + 4 * p);
    values.push_back({23'd0, env.setup.port_from_user[p], 5'd0, 3'(env.setup.port_tenant[p])});
  end

  earliest = 0;
  for (int round = 0; round < 2; round++) begin
    foreach (addrs[i]) begin
      stk_tb_apb_op  write_op;
      stk_tb_apb_op  first_read;
      stk_tb_apb_op  second_read;
      stk_tb_axi_txn txn;
      int unsigned   port;
      bit            write;
      string         what;
      port  = (i + round) % 4;
      write = (i + round) % 2;
      what  = $sformatf("map_settle: write of 0x%03h, %s on port %0d", addrs[i],
                        write ? "AW" : "AR", port);
      env.quiesce();
      txn = make(port, write, 0, env.setup.tenant[0].base_line + rng.below(64));
      write_op    = apb_op(1, addrs[i], values[i]);
      first_read  = apb_op(0, REG_STATUS);
      second_read = apb_op(0, REG_STATUS);
      env.apb.queue.push_back(write_op);
      if (round == 0) begin
        env.apb.queue.push_back(first_read);
        env.apb.queue.push_back(second_read);
      end
      wait_op(write_op);
      env.axi[port].push(txn);
      if (round == 1) begin
        @(env.clock.tick);
        env.apb.queue.push_back(first_read);
        env.apb.queue.push_back(second_read);
      end
      wait_op(second_read);
      wait_done(txn);

      if (write_op.slverr) stk_tb_log::error({what, ": PSLVERR with no request outstanding"});
      if (first_read.setup_cycle != write_op.cycle + 1 + round ||
          second_read.setup_cycle != write_op.cycle + 3 + round) begin
        stk_tb_log::error($sformatf(
                          "%s: STATUS sampled at %0d and %0d, write access at %0d",
                          what,
                          first_read.setup_cycle,
                          second_read.setup_cycle,
                          write_op.cycle
                          ));
      end
      if (!first_read.rdata[ST_MAP_CONFLICT])
        stk_tb_log::error($sformatf("%s: MAP_CONFLICT clear at W + %0d", what, 1 + round));
      if (second_read.rdata[ST_MAP_CONFLICT])
        stk_tb_log::error($sformatf("%s: MAP_CONFLICT still set at W + %0d", what, 3 + round));
      if (txn.t_addr < write_op.cycle + 3) begin
        stk_tb_log::error($sformatf(
                          "%s: request taken %0d cycles after the write access, inside the settle",
                          what,
                          txn.t_addr - write_op.cycle
                          ));
      end
      if (earliest == 0 || txn.t_addr - write_op.cycle < earliest)
        earliest = int'(txn.t_addr - write_op.cycle);
      if (!write) expect_rresp(txn, RESP_OKAY, what);
      else if (txn.bresp != RESP_OKAY) stk_tb_log::error({what, ": BRESP not OKAY"});
    end
  end
  stk_tb_log::info($sformatf(
                   "map_settle: %0d map writes, earliest request taken %0d cycles after the write",
                   2 * addrs.size(),
                   earliest
                   ));
  env.quiesce();
endtask

// ---- init_start_repeat: INIT_START while INIT_BUSY or INIT_DONE ------------------
// A second write of CTRL.INIT_START during training, and more after init
// under traffic and at rest, must be taken without PSLVERR and do nothing:
// one training request, one mode-register sequence (the PHY model fails any
// later MRS or any command before a new training ends), INIT_DONE held.

task init_start_repeat();
  bit [31:0] value;
  bit        during_busy;
  env.setup.train_delay = 400;
  env.program_registers();
  during_busy = 0;
  fork
    env.start_init();
    begin
      while (env.phy.train_state != stk_tb_phy_stack::TR_BUSY) @(env.clock.tick);
      env.clock.wait_cycles(50);
      env.apb.write(REG_CTRL, 32'h1);
      during_busy = env.phy.train_state == stk_tb_phy_stack::TR_BUSY;
      env.apb.expect_read(REG_STATUS, 1 << ST_INIT_BUSY, INIT_BITS,
                          "init_start_repeat: STATUS after INIT_START during training");
      env.apb.expect_read(REG_CTRL, 0, '1, "init_start_repeat: CTRL during training");
    end
  join
  env.wait_status_clear(ST_TIMING_PENDING, 200, "timing commit written before init");
  if (!during_busy)
    stk_tb_log::error("init_start_repeat: the second INIT_START did not land during training");
  if (env.phy.train_requests != 1) begin
    stk_tb_log::error($sformatf(
                      "init_start_repeat: %0d training requests, expected 1",
                      env.phy.train_requests
                      ));
  end

  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 512;
    env.traffic[p].partial_percent = 20;
  end
  set_backpressure(80, 10);
  foreach (env.axi[p]) env.start_traffic(p, txns);
  for (int i = 0; i < 4; i++) begin
    env.clock.wait_cycles(rng.range(50, 400));
    env.apb.write(REG_CTRL, 32'h1);
    env.apb.expect_read(REG_CTRL, 0, '1, "init_start_repeat: CTRL after INIT_START");
    for (int k = 0; k < 8; k++) begin
      env.apb.expect_read(REG_STATUS, 1 << ST_INIT_DONE, INIT_BITS,
                          "init_start_repeat: STATUS after INIT_START under traffic");
      env.clock.wait_cycles(20);
    end
  end
  env.drain("init_start_repeat");
  env.quiesce();

  env.apb.write(REG_CTRL, 32'h1);
  env.clock.wait_cycles(2 * env.setup.train_delay);
  env.apb.expect_read(REG_STATUS, 1 << ST_INIT_DONE, INIT_BITS,
                      "init_start_repeat: STATUS after INIT_START at rest");
  run_traffic(txns / 4);
  env.quiesce();
  if (env.phy.train_requests != 1) begin
    stk_tb_log::error($sformatf(
                      "init_start_repeat: %0d training requests after init, expected 1",
                      env.phy.train_requests
                      ));
  end
endtask

// ---- id_tenant_switch: one ID carries one tenant at a time ---------------------
// R (B) is held stalled on port 0 while one ID has a read (write) of tenant 0
// outstanding. A second request of that ID and tenant must still be taken.
// The same ID with tenant 1 must not be taken while the first is outstanding,
// which lasts at least until its first beat (its B) is valid on the port.
// Two cycles are allowed for an output queue in front of R and B.

localparam int unsigned ID_SWITCH_ALLOWANCE = 2;
localparam int unsigned ID_SWITCH_STALL = 1500;

task id_tenant_switch();
  env.bring_up();
  env.axi[0].aw_gap_percent = 0;
  env.axi[0].ar_gap_percent = 0;
  env.axi[0].w_gap_percent  = 0;
  for (int round = 0; round < 4; round++) begin
    id_switch_round(0, 8'(16 + round), round % 4);
    id_switch_round(1, 8'(32 + round), (round + 1) % 4);
  end
  env.quiesce();
endtask

task id_switch_round(bit write, bit [7:0] id, int unsigned channel);
  stk_tb_axi_txn first;
  stk_tb_axi_txn same;
  stk_tb_axi_txn other;
  longint        first_valid;
  string         what;
  what = $sformatf("id_tenant_switch: %s id 0x%02h ch%0d", write ? "write" : "read", id, channel);
  if (write) env.axi[0].b_ready_percent = 0;
  else env.axi[0].r_ready_percent = 0;
  first = make(0, write, 0, line_at(0, channel, rng.below(4), rng.below(4), 1, 0), 3, 0, id);
  same  = make(0, write, 0, line_at(0, channel, rng.below(4), rng.below(4), 2, 5), 0, 0, id);
  other = make(0, write, 1, line_at(1, channel, rng.below(4), rng.below(4), 1, 3), 0, 0, id);
  env.axi[0].push(first);
  env.axi[0].push(same);
  env.axi[0].push(other);

  first_valid = -1;
  for (int i = 0; i < int'(ID_SWITCH_STALL); i++) begin
    @(env.clock.tick);
    if (first_valid < 0) begin
      if (write && env.axi[0].last_rsp.b_valid && env.axi[0].last_rsp.b.id == id)
        first_valid = env.clock.cycle;
      if (!write && env.axi[0].last_rsp.r_valid && env.axi[0].last_rsp.r.id == id)
        first_valid = env.clock.cycle;
    end
  end
  env.touch_progress();
  if (same.t_addr < 0)
    stk_tb_log::error({what, ": second request of the same tenant not taken while stalled"});
  if (first_valid < 0) stk_tb_log::error({what, ": no response valid within the stall"});
  if (other.t_addr >= 0 && (first_valid < 0 ||
                           other.t_addr + ID_SWITCH_ALLOWANCE < first_valid)) begin
    stk_tb_log::error($sformatf(
                      "%s: tenant 1 taken at %0d, tenant 0 taken at %0d, its first response valid at %0d",
                      what,
                      other.t_addr,
                      first.t_addr,
                      first_valid
                      ));
  end
  stk_tb_log::info($sformatf(
                   "%s: first taken at %0d, response valid at %0d, tenant 1 %s",
                   what,
                   first.t_addr,
                   first_valid,
                   other.t_addr >= 0 ? $sformatf("taken at %0d", other.t_addr) : "held"
                   ));

  env.axi[0].b_ready_percent = 100;
  env.axi[0].r_ready_percent = 100;
  wait_done(first);
  wait_done(same);
  wait_done(other);
  if (!write) begin
    expect_rresp(first, RESP_OKAY, what);
    expect_rresp(same, RESP_OKAY, what);
    expect_rresp(other, RESP_OKAY, what);
    if (other.t_first_r < same.t_first_r || same.t_first_r < first.t_first_r)
      stk_tb_log::error({what, ": R of one ID out of AR order"});
  end else begin
    if (first.bresp != RESP_OKAY || same.bresp != RESP_OKAY || other.bresp != RESP_OKAY)
      stk_tb_log::error({what, ": BRESP not OKAY"});
    if (other.t_b < same.t_b || same.t_b < first.t_b)
      stk_tb_log::error({what, ": B of one ID out of AW order"});
  end
  env.quiesce();
endtask

// ---- erasure_commit_held: a newer erasure commit replaces a held one -----------
// Two commits of channel 0 four cycles apart. Garbage in a lane of the last
// mask must be corrected without a log entry, and garbage in a lane of the
// earlier mask must be logged as a correction outside the erased lanes.
// Then the rising-edge rule of IRQ_STATUS.ERASURE_FULL at eight lanes.

task erasure_commit_held();
  longint unsigned line;
  env.bring_up();
  env.apb.write(REG_IRQ_ENABLE, 32'h0);
  line = line_at(0, 0, 0, 0, 0, 0);
  run_txn(make(0, 1, 0, line, 15));
  env.quiesce();

  back_to_back_erasure(72'(1) << 3, 72'(1) << 9);
  held_mask_reads(line, 9, 1, "erasure_commit_held: last mask, lane 9");
  held_mask_reads(line, 3, 0, "erasure_commit_held: replaced mask, lane 3");

  back_to_back_erasure(72'(1) << 5, '0);
  held_mask_reads(line, 5, 0, "erasure_commit_held: empty last mask, lane 5");
  held_mask_reads(line, 9, 0, "erasure_commit_held: empty last mask, lane 9");

  erasure_full_edges(line);
  env.quiesce();
endtask

// ERASURE_PENDING has one bit per channel, and every one must clear
task wait_erasure_applied(string what);
  bit [31:0] value;
  for (int i = 0; i < 200; i++) begin
    env.apb.read(REG_STATUS, value);
    if (value[ST_ERASURE_PEND+:4] == 0) return;
  end
  stk_tb_log::error({what, ": STATUS.ERASURE_PENDING still set after 200 polls"});
endtask

task write_erasure_shadow(int unsigned channel, bit [71:0] mask);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel, mask[31:0]);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel + 4, mask[63:32]);
  env.apb.write(REG_ERASURE_MASK + 'h10 * channel + 8, {24'd0, mask[71:64]});
endtask

// The shadow of channel 0 differs from the first mask only in its lowest
// word, so one shadow write separates the two commits.
task back_to_back_erasure(bit [71:0] first, bit [71:0] last);
  stk_tb_apb_op ops[$];
  if (first[71:32] != last[71:32]) stk_tb_log::error("test setup: masks differ above lane 31");
  write_erasure_shadow(0, first);
  ops.push_back(apb_op(1, REG_COMMIT, 32'h10));
  ops.push_back(apb_op(1, REG_ERASURE_MASK, last[31:0]));
  ops.push_back(apb_op(1, REG_COMMIT, 32'h10));
  foreach (ops[i]) env.apb.queue.push_back(ops[i]);
  wait_op(ops[$]);
  foreach (ops[i]) begin
    if (ops[i].slverr) stk_tb_log::error($sformatf(
                                         "erasure_commit_held: PSLVERR on access %0d of 0x%03h",
                                         i,
                                         ops[i].addr
                                         ));
  end
  if (ops[2].cycle != ops[0].cycle + 4) stk_tb_log::error("erasure_commit_held: commits not 4 cycles apart");
  wait_erasure_applied("erasure_commit_held");
endtask

// Reads the 16 lines with garbage in one lane of channel 0. Every read
// corrects and counts the line. With the lane erased no entry may be
// logged, otherwise every line is logged as a correction.
task held_mask_reads(longint unsigned line, int unsigned lane, bit erased, string what);
  stk_tb_axi_txn txn;
  longint        corrupted;
  bit     [31:0] value;
  env.apb.write(REG_CNT, 0);
  env.phy.chan[0].garbage_lanes = 72'(1) << lane;
  corrupted = env.phy.chan[0].count_corrupted;
  txn = make(1, 0, 0, line, 15);
  run_txn(txn);
  env.quiesce();
  env.phy.chan[0].garbage_lanes = '0;
  corrupted = env.phy.chan[0].count_corrupted - corrupted;
  env.clock.wait_cycles(200);
  expect_rresp(txn, RESP_OKAY, what);
  expect_counter(0, 0, corrupted, {what, " CNT_CORRECTED"});
  expect_counter(0, 1, 0, {what, " CNT_UNCORRECTABLE"});
  env.apb.read(REG_ELOG_STATUS, value);
  if (value[5:0] != (erased ? 0 : corrupted)) begin
    stk_tb_log::error($sformatf(
                      "%s: %0d log entries for %0d corrected lines, lane %s",
                      what,
                      value[5:0],
                      corrupted,
                      erased ? "erased" : "not erased"
                      ));
  end
  env.apb.expect_read(REG_ELOG_DROPS, 0, '1, {what, " ELOG_DROPS"});
  if (value[8]) begin
    env.apb.expect_read(REG_ELOG_INFO, 32'h0000_0101, 32'h0000_0F03, {
                        what, " ELOG_INFO of the head (corrected, one error)"});
  end
  for (int i = 0; i < int'(value[5:0]); i++) env.apb.write(REG_ELOG_POP, 32'h1);
  env.apb.expect_read(REG_ELOG_STATUS, 0, 32'h13F, {what, " ELOG_STATUS after the pops"});
endtask

// ERASURE_FULL is a level per channel. Its IRQ bit is set on the rising
// edge of any channel's flag and not again while a flag stays high.
task erasure_full_edges(longint unsigned line);
  bit [31:0] full_bit;
  bit [71:0] full;
  bit [71:0] seven;
  full_bit = 1 << IRQ_ERASURE_FULL;
  full  = 72'hFF << 20;
  seven = 72'h7F << 20;
  env.apb.write(REG_POISON_CTRL, 32'h0000_000F);

  write_erasure_shadow(0, full);
  env.apb.write(REG_COMMIT, 32'h10);
  wait_erasure_applied("eight-lane commit of channel 0");
  env.apb.expect_read(REG_STATUS, 1 << ST_ERASURE_FULL, 'hF << ST_ERASURE_FULL,
                      "erasure_full: STATUS.ERASURE_FULL of channel 0");
  env.apb.expect_read(REG_IRQ_STATUS, full_bit, full_bit, "erasure_full: bit set by channel 0");

  env.apb.write(REG_IRQ_STATUS, full_bit);
  run_txn(make(2, 0, 0, line, 15));
  env.clock.wait_cycles(100);
  env.apb.expect_read(REG_STATUS, 1 << ST_ERASURE_FULL, 'hF << ST_ERASURE_FULL,
                      "erasure_full: channel 0 flag held");
  env.apb.expect_read(REG_IRQ_STATUS, 0, full_bit, "erasure_full: bit set again by a held level");

  write_erasure_shadow(1, full);
  env.apb.write(REG_COMMIT, 32'h20);
  wait_erasure_applied("eight-lane commit of channel 1");
  env.apb.expect_read(REG_STATUS, 3 << ST_ERASURE_FULL, 'hF << ST_ERASURE_FULL,
                      "erasure_full: flags of channels 0 and 1");
  env.apb.expect_read(REG_IRQ_STATUS, full_bit, full_bit,
                      "erasure_full: bit set by channel 1 while channel 0 is held");

  env.apb.write(REG_IRQ_STATUS, full_bit);
  write_erasure_shadow(0, seven);
  env.apb.write(REG_COMMIT, 32'h10);
  wait_erasure_applied("seven-lane commit of channel 0");
  env.apb.expect_read(REG_STATUS, 2 << ST_ERASURE_FULL, 'hF << ST_ERASURE_FULL,
                      "erasure_full: flag of channel 1 alone");
  env.apb.expect_read(REG_IRQ_STATUS, 0, full_bit, "erasure_full: bit set by a falling flag");

  write_erasure_shadow(0, full);
  env.apb.write(REG_COMMIT, 32'h10);
  wait_erasure_applied("second eight-lane commit of channel 0");
  env.apb.expect_read(REG_IRQ_STATUS, full_bit, full_bit,
                      "erasure_full: bit set by channel 0 rising again");

  write_erasure_shadow(0, '0);
  write_erasure_shadow(1, '0);
  env.apb.write(REG_COMMIT, 32'h30);
  wait_erasure_applied("mask removal");
  env.apb.expect_read(REG_STATUS, 0, 'hF << ST_ERASURE_FULL, "erasure_full: flags after removal");
  env.apb.write(REG_IRQ_STATUS, full_bit);
  run_txn(make(3, 0, 0, line, 15));
endtask

// ---- window_straddle: bursts that leave their tenant window ----------------------
// Tenant 5 has a window of 16 lines (1 KiB), so an INCR burst within one
// 4 KiB page can run past its end. Read beats of lines inside the window
// must be OKAY with their data and the rest DECERR. A write is answered
// DECERR and its lines inside the window are written, which the read-back
// of every window line checks through the scoreboard.

localparam int unsigned STRADDLE_TENANT = 5;
localparam int unsigned STRADDLE_LOG2 = 4;

task window_straddle();
  longint unsigned base;
  int unsigned     lines;
  env.setup.tenant[STRADDLE_TENANT].log2 = STRADDLE_LOG2;
  env.bring_up();
  base  = env.setup.tenant[STRADDLE_TENANT].base_line;
  lines = 1 << STRADDLE_LOG2;
  run_txn(make(0, 1, STRADDLE_TENANT, base, lines - 1));
  env.quiesce();

  for (int i = 0; i < 24; i++) begin
    stk_tb_axi_txn txn;
    int unsigned   start;
    int unsigned   len;
    bit            write;
    string         what;
    start = rng.below(lines);
    len   = rng.range(lines - start, 2 * lines - 1 - start);
    write = i % 2;
    what  = $sformatf("window_straddle: %s of lines %0d to %0d", write ? "write" : "read", start,
                      start + len);
    txn   = make(rng.below(4), write, STRADDLE_TENANT, base + start, len, write ? 20 : 0,
                 8'(rng.below(4)));
    run_txn(txn);
    if (write) begin
      if (txn.bresp != RESP_DECERR) stk_tb_log::error({what, ": BRESP not DECERR"});
    end else begin
      if (txn.rresp.size() != len + 1) stk_tb_log::error({what, ": beats missing"});
      foreach (txn.rresp[n]) begin
        stk_resp_e expected;
        expected = (start + n < lines) ? RESP_OKAY : RESP_DECERR;
        if (txn.rresp[n] != expected) begin
          stk_tb_log::error($sformatf(
                            "%s: RRESP %s on beat %0d, expected %s",
                            what,
                            txn.rresp[n].name(),
                            n,
                            expected.name()
                            ));
          break;
        end
      end
    end
    if (rng.chance(50)) begin
      txn = make(rng.below(4), 0, STRADDLE_TENANT, base, lines - 1);
      run_txn(txn);
      expect_rresp(txn, RESP_OKAY, {what, ", read-back"});
    end
  end
  env.quiesce();
endtask
