// ============================================================================
// stk_tb_tests_apb.svh
// APB transfers back to back, errors and snapshots
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Scripts of back-to-back transfers -------------------------------------------
// A script is queued whole, so the driver starts each setup phase in the
// cycle after the previous access phase and PSEL stays high throughout. Every
// read is compared with the value the script expects under its mask, and
// every access with the PSLVERR it expects.

stk_tb_apb_op script_op   [$];
bit    [31:0] script_data [$];
bit    [31:0] script_mask [$];
bit           script_error[$];

function stk_tb_apb_op script_read(int unsigned addr, bit [31:0] expected, bit [31:0] mask,
                                   bit error = 0);
  script_op.push_back(apb_op(0, addr));
  script_data.push_back(expected);
  script_mask.push_back(mask);
  script_error.push_back(error);
  return script_op[$];
endfunction

function void script_write(int unsigned addr, bit [31:0] data, bit error = 0);
  script_op.push_back(apb_op(1, addr, data));
  script_data.push_back(0);
  script_mask.push_back(0);
  script_error.push_back(error);
endfunction

function string op_text(stk_tb_apb_op op);
  if (op.write) return $sformatf("write 0x%03h = 0x%08h", op.addr, op.wdata);
  return $sformatf("read 0x%03h", op.addr);
endfunction

task script_run(string what);
  int unsigned reads;
  int unsigned refused;
  if (script_op.size() == 0) return;
  foreach (script_op[i]) env.apb.queue.push_back(script_op[i]);
  wait_op(script_op[$]);
  reads = 0;
  refused = 0;
  foreach (script_op[i]) begin
    if (!script_op[i].write) reads++;
    if (script_error[i]) refused++;
  end
  stk_tb_log::info($sformatf(
                   "%s: %0d transfers from cycle %0d to %0d, %0d reads, %0d to be refused",
                   what,
                   script_op.size(),
                   script_op[0].setup_cycle,
                   script_op[$].cycle,
                   reads,
                   refused
                   ));
  foreach (script_op[i]) begin
    stk_tb_apb_op op;
    op = script_op[i];
    if (i > 0 && op.setup_cycle != script_op[i-1].cycle + 1)
      stk_tb_log::error($sformatf(
                        "%s: %s set up at cycle %0d, the previous access phase was at %0d",
                        what,
                        op_text(op),
                        op.setup_cycle,
                        script_op[i-1].cycle
                        ));
    if (op.cycle != op.setup_cycle + 1)
      stk_tb_log::error($sformatf(
                        "%s: %s completed %0d cycles after its setup phase",
                        what,
                        op_text(op),
                        op.cycle - op.setup_cycle
                        ));
    if (op.slverr != script_error[i])
      stk_tb_log::error($sformatf(
                        "%s: %s, transfer %0d, PSLVERR %0d, expected %0d",
                        what,
                        op_text(op),
                        i,
                        op.slverr,
                        script_error[i]
                        ));
    if (!op.write && (op.rdata & script_mask[i]) != (script_data[i] & script_mask[i]))
      stk_tb_log::error($sformatf(
                        "%s: %s, transfer %0d, returned 0x%08h, expected 0x%08h under mask 0x%08h",
                        what,
                        op_text(op),
                        i,
                        op.rdata,
                        script_data[i],
                        script_mask[i]
                        ));
  end
  script_op.delete();
  script_data.delete();
  script_mask.delete();
  script_error.delete();
endtask

// ---- Register model --------------------------------------------------------------
// Registers whose value the testbench knows from the specification: the
// field mask, the legal range of the field and the value after bring-up.
// Reserved bits read 0, so reads are compared on all 32 bits. REG_FIXED
// registers are read only, REG_LIVE ones take writes at any time, and
// REG_AT_REST ones only before traffic (HIST_EDGE, because the end-of-run
// check bins every sample with the final edges).

localparam int unsigned REG_FIXED = 0;
localparam int unsigned REG_LIVE = 1;
localparam int unsigned REG_AT_REST = 2;

int unsigned model_addr [$];
bit   [31:0] model_mask [$];
int unsigned model_low  [$];
int unsigned model_high [$];
int unsigned model_kind [$];
bit   [31:0] model_value[$];

function void model_add(int unsigned addr, bit [31:0] mask, int unsigned low, int unsigned high,
                        bit [31:0] value, int unsigned kind = REG_LIVE);
  model_addr.push_back(addr);
  model_mask.push_back(mask);
  model_low.push_back(low);
  model_high.push_back(high);
  model_kind.push_back(kind);
  model_value.push_back(value);
endfunction

function int unsigned timing_mask(int unsigned index);
  case (index)
    T_RFC_AB, T_RFC_PB, T_XS: return 'hFFF;
    T_REFI:                   return 'hFFFF;
    default:                  return 'hFF;
  endcase
endfunction

// Values after env.bring_up()
function void model_init();
  model_addr.delete();
  model_mask.delete();
  model_low.delete();
  model_high.delete();
  model_kind.delete();
  model_value.delete();
  model_add(REG_ID, '1, 0, 0, ID_VALUE, REG_FIXED);
  model_add(REG_CONFIG, '1, 0, 0, 32'h844, REG_FIXED);
  model_add(REG_IRQ_ENABLE, 'h1FF, 0, 'h1FF, 32'h73);
  for (int i = 0; i < NUM_TIMING; i++)
    model_add(REG_TIMING + 4 * i, timing_mask(i), 1, timing_mask(i), env.setup.timing[i]);
  model_add(REG_IDLE_CLOSE, 'hFF, 0, 'hFF, env.setup.idle_close);
  for (int t = 0; t < NUM_TENANTS; t++) begin
    model_add(REG_QUANTUM + 4 * t, 'hFF, 1, 'hFF, env.setup.quantum[t]);
    model_add(REG_TOKEN_RATE + 4 * t, 'hFFF, 0, 'hFFF, 'h400);
    model_add(REG_TOKEN_DEPTH + 4 * t, 'hFFF, 1, 'hFFF, 'h100);
  end
  model_add(REG_STARVE_CAP, 'hFFFF, 1, 'hFFFF, 'h400);
  model_add(REG_LC_RESERVE, 'h7F, 0, 32, 0);
  model_add(REG_AGE_CAP_LC, 'hFFF, 1, 'hFFF, 'h40);
  model_add(REG_AGE_CAP_RD, 'hFFF, 1, 'hFFF, 'h200);
  model_add(REG_AGE_CAP_WR, 'hFFF, 1, 'hFFF, 'h400);
  model_add(REG_PD_IDLE, 'hFFFF, 1, 'hFFFF, 'h40);
  model_add(REG_SR_IDLE, 'hFF_FFFF, 1, 'hFF_FFFF, 'h1_0000);
  model_add(REG_SCRUB_INTERVAL, 'hFF_FFFF, 1, 'hFF_FFFF, 'h1000);
  for (int i = 0; i < HIST_BINS - 1; i++)
    model_add(REG_HIST_EDGE + 4 * i, 'hFFFF, 0, 'hFFFF, 24 + 8 * i, REG_AT_REST);
endfunction

// Unmapped offsets of the specification: the hole in the QoS page, offsets
// at or above 0x1000, and offsets with PADDR[1:0] not zero
localparam int unsigned UNMAPPED[6] = '{'h79C, 'hFF0, 'h1000, 'hFFFC, 'h102, 'h011};

function bit [31:0] reserved_noise(bit [31:0] mask);
  if (rng.chance(50)) return 0;
  return rng.next32() & ~mask;
endfunction

// A register that takes writes now
function int unsigned model_pick_writable(bit at_rest);
  int unsigned index;
  do index = rng.below(model_addr.size());
  while (model_kind[index] == REG_FIXED || (model_kind[index] == REG_AT_REST && !at_rest));
  return index;
endfunction

// A register that has values outside its legal range
function int unsigned model_pick_limited();
  int unsigned index;
  do index = rng.below(model_addr.size());
  while (model_kind[index] != REG_LIVE ||
         (model_low[index] == 0 && model_high[index] == model_mask[index]));
  return index;
endfunction

function void model_read(int unsigned index);
  void'(script_read(model_addr[index], model_value[index], '1));
endfunction

function void model_write(int unsigned index, int unsigned field);
  script_write(model_addr[index], field | reserved_noise(model_mask[index]));
  model_value[index] = field;
endfunction

function void model_legal_write(int unsigned index);
  model_write(index, model_low[index] + rng.below(model_high[index] - model_low[index] + 1));
endfunction

// One access that must be refused, followed by a good one. An illegal
// value with all field bits zero may carry reserved bits, and it is still
// a write of zero.
function void model_bad_access(bit at_rest);
  int unsigned pick;
  int unsigned index;
  pick = rng.below(4);
  case (pick)
    0: void'(script_read(UNMAPPED[rng.below(6)], 0, '1, 1));
    1: script_write(UNMAPPED[rng.below(6)], rng.next32(), 1);
    2: begin
      index = model_pick_limited();
      if (model_low[index] > 0 && (model_high[index] == model_mask[index] || rng.chance(50)))
        script_write(model_addr[index], reserved_noise(model_mask[index]), 1);
      else
        script_write(model_addr[index],
                     model_high[index] + 1 + rng.below(model_mask[index] - model_high[index]), 1);
    end
    default: begin
      index = rng.below(2);
      script_write(model_addr[index], rng.next32(), 1);
    end
  endcase
  if (rng.chance(50)) model_read(rng.below(model_addr.size()));
  else model_legal_write(model_pick_writable(at_rest));
endfunction

// A random script of count transfers over the model: reads, legal writes,
// reads of the register just written, and refused accesses at bad_percent
task model_script(int unsigned count, int unsigned bad_percent, bit at_rest, string what);
  int unsigned last_write;
  bit          wrote;
  wrote = 0;
  while (script_op.size() < count) begin
    if (rng.chance(bad_percent)) begin
      model_bad_access(at_rest);
      wrote = 0;
    end else if (wrote && rng.chance(50)) begin
      model_read(last_write);
      wrote = 0;
    end else if (rng.chance(60)) begin
      model_read(rng.below(model_addr.size()));
      wrote = 0;
    end else begin
      last_write = model_pick_writable(at_rest);
      model_legal_write(last_write);
      wrote = 1;
    end
  end
  script_run(what);
endtask

// Every model register read once, in random order
task model_read_all(string what);
  int unsigned order[$];
  foreach (model_addr[i]) order.push_back(i);
  order.shuffle();
  foreach (order[i]) model_read(order[i]);
  script_run(what);
endtask

// ---- apb_write_read: the transfer after a write reads the written value ----------

task apb_write_read();
  stk_tb_timing_t  longer;
  int unsigned     row_base;
  longint unsigned line;
  stk_tb_axi_txn   txn;
  env.bring_up();

  // timing shadows, COMMIT.TIMING, and a shadow write right behind it
  longer = env.setup.timing;
  longer[T_RC] = 100;
  longer[T_RAS] = 70;
  script_write(REG_TIMING + 4 * T_RC, 100);
  void'(script_read(REG_TIMING + 4 * T_RC, 100, '1));
  script_write(REG_TIMING + 4 * T_RAS, 32'hA5A5_0000 | 70);
  void'(script_read(REG_TIMING + 4 * T_RAS, 70, '1));
  script_run("apb_write_read timing shadows");
  foreach (env.phy.chan[c]) env.phy.chan[c].open_commit(longer);
  script_write(REG_COMMIT, 32'h1);
  void'(script_read(REG_STATUS, 1 << ST_TIMING_PENDING, 1 << ST_TIMING_PENDING));
  script_write(REG_TIMING + 4 * T_RC, env.setup.timing[T_RC]);
  void'(script_read(REG_TIMING + 4 * T_RC, env.setup.timing[T_RC], '1));
  script_run("apb_write_read COMMIT.TIMING");
  env.wait_status_clear(ST_TIMING_PENDING, 2000, "apb_write_read timing commit");
  foreach (env.phy.chan[c]) env.phy.chan[c].close_commit(env.status_clear_cycle);

  // The committed T_RC is 100 and the shadow 65, so the PHY model fails any
  // ACT to a bank closer than 100 DRAM clocks to the one before.
  foreach (env.traffic[p]) begin
    env.traffic[p].tenants = '{0, 1, 2, 3};
    env.traffic[p].region_lines = 2048;
    env.traffic[p].max_len = 3;
  end
  run_traffic(txns / 3);
  env.quiesce();

  // QoS shadows and COMMIT.QOS
  script_write(REG_QUANTUM + 4 * 3, 7);
  void'(script_read(REG_QUANTUM + 4 * 3, 7, '1));
  script_write(REG_TOKEN_RATE + 4 * 5, 32'h0123);
  void'(script_read(REG_TOKEN_RATE + 4 * 5, 32'h0123, '1));
  script_write(REG_TENANT_QOS + 4 * 6, 32'h2003);
  void'(script_read(REG_TENANT_QOS + 4 * 6, 32'h2003, '1));
  script_write(REG_COMMIT, 32'h2);
  void'(script_read(REG_QUANTUM + 4 * 3, 7, '1));
  script_write(REG_QUANTUM + 4 * 3, env.setup.quantum[3]);
  void'(script_read(REG_QUANTUM + 4 * 3, env.setup.quantum[3], '1));
  script_write(REG_TOKEN_RATE + 4 * 5, 32'h0400);
  script_write(REG_TENANT_QOS + 4 * 6, 32'h4001);
  void'(script_read(REG_TENANT_QOS + 4 * 6, 32'h4001, '1));
  script_write(REG_COMMIT, 32'h2);
  script_run("apb_write_read QoS shadows");

  // ROW_BASE of tenant 7 moved past every other tenant's rows while idle.
  // STATUS in the second transfer after the write (setup phase at W + 3)
  // must show the settled map without a conflict.
  row_base = 2 * NUM_TENANTS * env.setup.rows_of(7);
  script_write(REG_ROW_BASE + 'h20 * 7, row_base);
  void'(script_read(REG_ROW_BASE + 'h20 * 7, row_base, '1));
  void'(script_read(REG_STATUS, 0, 1 << ST_MAP_CONFLICT));
  script_write(REG_WIN_CTRL + 'h20 * 7, 0);
  void'(script_read(REG_WIN_CTRL + 'h20 * 7, 0, '1));
  script_write(REG_WIN_CTRL + 'h20 * 7, 1);
  void'(script_read(REG_WIN_CTRL + 'h20 * 7, 1, '1));
  script_run("apb_write_read map registers");
  env.setup.tenant[7].row_base = row_base;

  // Lines of tenant 7 now live in the new rows: a fresh line reads the
  // background of its new cell, and a written one is found there by the
  // end-of-test comparison with the stack.
  line = env.setup.tenant[7].base_line + 40;
  txn  = make(1, 0, 7, line, 3);
  run_txn(txn);
  expect_rresp(txn, RESP_OKAY, "apb_write_read fresh lines of tenant 7 after ROW_BASE");
  run_txn(make(2, 1, 7, line + 16, 3));
  txn = make(3, 0, 7, line + 16, 3);
  run_txn(txn);
  expect_rresp(txn, RESP_OKAY, "apb_write_read lines of tenant 7 written after ROW_BASE");
  env.quiesce();

  // IRQ_ENABLE with IRQ_STATUS.PHY_ERROR set. irq_o is checked in the access
  // phase of the read that follows each write, one cycle after the write
  // took effect.
  env.phy.chan[3].spurious_next = 1;
  for (int i = 0; i < 200 && env.irq !== 1'b1; i++) @(env.clock.tick);
  if (env.irq !== 1'b1)
    stk_tb_log::error("apb_write_read: irq_o low after a spurious read-valid with PHY_ERROR enabled");
  script_write(REG_IRQ_ENABLE, 32'h0);
  void'(script_read(REG_IRQ_ENABLE, 32'h0, '1));
  script_run("apb_write_read IRQ_ENABLE cleared");
  if (env.irq !== 1'b0) stk_tb_log::error("apb_write_read: irq_o high after IRQ_ENABLE was cleared");
  script_write(REG_IRQ_ENABLE, 32'hFFFF_FE00 | (1 << IRQ_PHY_ERROR));
  void'(script_read(REG_IRQ_ENABLE, 1 << IRQ_PHY_ERROR, '1));
  script_run("apb_write_read IRQ_ENABLE.PHY_ERROR set");
  if (env.irq !== 1'b1)
    stk_tb_log::error("apb_write_read: irq_o low after IRQ_ENABLE.PHY_ERROR was set");
  void'(script_read(REG_IRQ_STATUS, 1 << IRQ_PHY_ERROR, '1));
  script_write(REG_IRQ_STATUS, 1 << IRQ_PHY_ERROR);
  void'(script_read(REG_IRQ_STATUS, 0, '1));
  void'(script_read(REG_PHY_ERROR, 1 << 7, '1));
  script_write(REG_PHY_ERROR, 1 << 7);
  void'(script_read(REG_PHY_ERROR, 0, '1));
  script_run("apb_write_read IRQ_STATUS and PHY_ERROR cleared");
  if (env.irq !== 1'b0) stk_tb_log::error("apb_write_read: irq_o high after IRQ_STATUS was cleared");
  script_write(REG_IRQ_ENABLE, 32'h73);
  void'(script_read(REG_IRQ_ENABLE, 32'h73, '1));
  script_run("apb_write_read IRQ_ENABLE restored");
  env.quiesce();
endtask

// ---- apb_back_to_back: reads of different registers with PSEL held -------------

task apb_back_to_back();
  env.bring_up();
  model_init();
  model_read_all("apb_back_to_back reset and bring-up values");

  // every writable register given a new value, then all read back
  foreach (model_addr[i]) if (model_kind[i] != REG_FIXED) model_legal_write(i);
  script_run("apb_back_to_back writes");
  model_read_all("apb_back_to_back written values");
  model_script(300, 0, 1, "apb_back_to_back at rest");

  // the same under traffic on every port, HIST_EDGE only read
  foreach (env.traffic[p]) env.traffic[p].region_lines = 1024;
  foreach (env.axi[p]) env.start_traffic(p, txns / 3);
  for (int round = 0; round < 4; round++) begin
    model_script(150, 0, 0, $sformatf("apb_back_to_back under traffic, round %0d", round));
    env.clock.wait_cycles(rng.below(50));
  end
  env.drain("apb_back_to_back traffic");
  model_read_all("apb_back_to_back final values");
  env.quiesce();
endtask

// ---- apb_counter_snapshot: counters read right after CNT_CTRL ---------------------
// Tenants 1, 4 and 6 move a known number of lines in each round, then
// CNT_CTRL is written and the next transfer reads one of their counters
// (RD_LINES_LO, WR_LINES_LO or a histogram bin), followed back to back by
// every counter of every tenant. The counts grow from round to round, so a
// snapshot older than the CNT_CTRL write fails. Round 2 also sets CLEAR, and
// the round after it must count from zero. Edges 0 to 13 are 0 and edge 14
// is 65,535, so every sample lands in bin 14 and each bin is known exactly.

task apb_counter_snapshot();
  int unsigned  active      [3] = '{1, 4, 6};
  longint       rd_expected [NUM_TENANTS];
  longint       wr_expected [NUM_TENANTS];
  longint       reads       [NUM_TENANTS];
  stk_tb_apb_op rd_op       [NUM_TENANTS];
  stk_tb_apb_op wr_op       [NUM_TENANTS];
  stk_tb_apb_op hist_op     [NUM_TENANTS] [HIST_BINS];
  env.bring_up();
  for (int i = 0; i < HIST_BINS - 1; i++) script_write(REG_HIST_EDGE + 4 * i, i == 14 ? 'hFFFF : 0);
  for (int i = 0; i < HIST_BINS - 1; i++)
    void'(script_read(REG_HIST_EDGE + 4 * i, i == 14 ? 'hFFFF : 0, '1));
  script_run("apb_counter_snapshot edges");
  foreach (rd_expected[t]) begin
    rd_expected[t] = 0;
    wr_expected[t] = 0;
    reads[t] = 0;
  end

  for (int round = 0; round < 5; round++) begin
    bit          clear;
    int unsigned first_tenant;
    int unsigned first_kind;
    string       first_name;
    string       what;
    clear = (round == 2);

    // known traffic, every line inside its window
    foreach (active[i]) begin
      int unsigned t;
      t = active[i];
      for (int n = 0; n < 1 + int'(rng.below(3)); n++) begin
        int unsigned len;
        len = rng.below(8);
        env.axi[t % 4].push(make(t % 4, 0, t, env.setup.tenant[t].base_line + 16 * rng.below(64),
                                 len, 0, 8'(t)));
        rd_expected[t] += len + 1;
        reads[t]++;
        len = rng.below(8);
        env.axi[t % 4].push(make(t % 4, 1, t, env.setup.tenant[t].base_line + 16 * rng.below(64),
                                 len, 0, 8'(t)));
        wr_expected[t] += len + 1;
      end
    end
    env.drain("apb_counter_snapshot traffic");
    env.quiesce();

    first_tenant = active[rng.below(3)];
    first_kind = round % 3;
    case (first_kind)
      0:       first_name = "RD_LINES_LO";
      1:       first_name = "WR_LINES_LO";
      default: first_name = "HIST bin 14";
    endcase
    what = $sformatf("apb_counter_snapshot round %0d (SNAPSHOT), first read %s of tenant %0d",
                     round, first_name, first_tenant);
    if (clear)
      what = $sformatf("apb_counter_snapshot round %0d (SNAPSHOT and CLEAR), first read %s of tenant %0d",
                       round, first_name, first_tenant);
    stk_tb_log::info(what);
    script_write(REG_CNT_CTRL, clear ? 32'h3 : 32'h1);
    case (first_kind)
      0: void'(script_read(REG_RD_LINES + 'h10 * first_tenant, 32'(rd_expected[first_tenant]), '1));
      1:
      void'(script_read(REG_RD_LINES + 'h10 * first_tenant + 8, 32'(wr_expected[first_tenant]), '1));
      default: void'(script_read(REG_HIST + 'h40 * first_tenant + 4 * 14, 32'(reads[first_tenant]), '1));
    endcase
    for (int t = 0; t < NUM_TENANTS; t++) begin
      rd_op[t] = script_read(REG_RD_LINES + 'h10 * t, 32'(rd_expected[t]), '1);
      void'(script_read(REG_RD_LINES + 'h10 * t + 4, 0, '1));
      wr_op[t] = script_read(REG_RD_LINES + 'h10 * t + 8, 32'(wr_expected[t]), '1);
      void'(script_read(REG_RD_LINES + 'h10 * t + 12, 0, '1));
      for (int b = 0; b < HIST_BINS; b++)
        hist_op[t][b] = script_read(REG_HIST + 'h40 * t + 4 * b, b == 14 ? 32'(reads[t]) : 0, '1);
    end
    script_run(what);

    // A CLEAR closes the interval, and the end-of-run check adds it back.
    if (clear) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        env.prev_rd_lines[t] += rd_op[t].rdata;
        env.prev_wr_lines[t] += wr_op[t].rdata;
        for (int b = 0; b < HIST_BINS; b++) env.prev_hist[t][b] += hist_op[t][b].rdata;
        rd_expected[t] = 0;
        wr_expected[t] = 0;
        reads[t] = 0;
      end
    end
  end
  env.quiesce();
endtask

// ---- apb_errors: refused accesses, each followed by a good one -------------------

task apb_errors();
  bit [31:0] latency;
  env.bring_up();
  model_init();
  latency = env.setup.latency_reg();

  // unmapped reads and writes
  foreach (UNMAPPED[i]) begin
    void'(script_read(UNMAPPED[i], 0, '1, 1));
    model_read(rng.below(model_addr.size()));
    script_write(UNMAPPED[i], rng.next32(), 1);
    model_legal_write(model_pick_writable(1));
  end
  void'(script_read(REG_LC_POLICY, 32'h0004_0020, '1));
  script_run("apb_errors unmapped offsets");

  // illegal values leave the register, and the next transfer shows it
  script_write(REG_TIMING + 4 * T_RC, 0, 1);
  void'(script_read(REG_TIMING + 4 * T_RC, env.setup.timing[T_RC], '1));
  script_write(REG_TIMING + 4 * T_REFI, 32'h0001_0000, 1);
  void'(script_read(REG_TIMING + 4 * T_REFI, env.setup.timing[T_REFI], '1));
  script_write(REG_TIMING + 4 * T_RFC_AB, 32'hFFFF_F000, 1);
  script_write(REG_TIMING + 4 * T_RFC_AB, env.setup.timing[T_RFC_AB] + 1);
  void'(script_read(REG_TIMING + 4 * T_RFC_AB, env.setup.timing[T_RFC_AB] + 1, '1));
  script_write(REG_TIMING + 4 * T_RFC_AB, env.setup.timing[T_RFC_AB]);
  script_write(REG_TOKEN_DEPTH + 4 * 2, 0, 1);
  void'(script_read(REG_TOKEN_DEPTH + 4 * 2, 'h100, '1));
  script_write(REG_LC_RESERVE, 33, 1);
  void'(script_read(REG_LC_RESERVE, 0, '1));
  script_write(REG_ID, 0, 1);
  void'(script_read(REG_ID, ID_VALUE, '1));
  script_write(REG_CONFIG, 32'hFFFF_FFFF, 1);
  void'(script_read(REG_CONFIG, 32'h844, '1));

  // static registers after init
  script_write(REG_LATENCY, 32'h0000_0A0C, 1);
  void'(script_read(REG_LATENCY, latency, '1));
  script_write(REG_REFRESH, env.setup.refresh_reg() ^ 32'h1, 1);
  void'(script_read(REG_REFRESH, env.setup.refresh_reg(), '1));
  script_write(REG_INIT_LEN, 2, 1);
  void'(script_read(REG_INIT_LEN, env.setup.init_len, '1));
  script_run("apb_errors illegal and static writes");

  // random script with one transfer in three refused, HIST_EDGE written too
  model_script(200, 30, 1, "apb_errors random at rest");

  // a map write with reads outstanding
  for (int i = 0; i < 8; i++)
    env.axi[0].push(make(0, 0, 0, env.setup.tenant[0].base_line + 16 * i, 15));
  while (env.axi[0].r_queue.size() == 0) @(env.clock.tick);
  script_write(REG_WIN_CTRL + 'h20 * 7, 0, 1);
  void'(script_read(REG_WIN_CTRL + 'h20 * 7, 1, '1));
  script_run("apb_errors map write with reads outstanding");
  env.drain("apb_errors reads");
  env.quiesce();

  // the same under traffic, HIST_EDGE only read
  foreach (env.traffic[p]) env.traffic[p].region_lines = 1024;
  foreach (env.axi[p]) env.start_traffic(p, txns / 3);
  for (int round = 0; round < 3; round++) begin
    model_script(120, 30, 0, $sformatf("apb_errors random under traffic, round %0d", round));
    env.clock.wait_cycles(rng.below(50));
  end
  env.drain("apb_errors traffic");
  model_read_all("apb_errors final values");
  env.quiesce();
endtask

// ---- apb_setup_value: a read returns the value at the end of its setup phase -------
// STATUS.MAP_CONFLICT reads 1 for the two cycles after a map register write
// (W + 1 and W + 2) and 0 after that, with a map free of conflicts. STATUS is
// read with its setup phase at W + 1 to W + 4, after a write of a map register
// with the value it holds, so only the cycle of the setup phase decides the
// expected value.

task apb_setup_value();
  int unsigned addrs[$];
  bit   [31:0] values[$];
  env.bring_up();
  addrs.push_back(REG_MAP_CTRL);
  values.push_back(32'(env.setup.xor_en));
  for (int t = 5; t < NUM_TENANTS; t++) begin
    addrs.push_back('h20 * t + REG_ROW_BASE);
    values.push_back(env.setup.tenant[t].row_base);
    addrs.push_back('h20 * t + REG_WIN_CTRL);
    values.push_back(32'(env.setup.tenant[t].enable));
  end
  for (int round = 0; round < 2; round++) begin
    foreach (addrs[i]) begin
      for (int gap = 0; gap < 4; gap++) begin
        stk_tb_apb_op write_op;
        stk_tb_apb_op read_op;
        bit           expected;
        write_op = apb_op(1, addrs[i], values[i]);
        read_op  = apb_op(0, REG_STATUS);
        env.apb.access(write_op);
        env.clock.wait_cycles(gap);
        env.apb.access(read_op);
        expected = (gap < 2);
        if (write_op.slverr || read_op.slverr)
          stk_tb_log::error($sformatf("apb_setup_value: PSLVERR on the write of 0x%03h or the read",
                                      addrs[i]));
        if (read_op.setup_cycle != write_op.cycle + 1 + gap)
          stk_tb_log::error($sformatf(
                            "apb_setup_value: testbench set STATUS up at W + %0d, meant W + %0d",
                            read_op.setup_cycle - write_op.cycle,
                            1 + gap
                            ));
        if (read_op.rdata[ST_MAP_CONFLICT] != expected)
          stk_tb_log::error($sformatf(
                            "apb_setup_value: write of 0x%03h, STATUS set up at W + %0d and accessed at W + %0d reads MAP_CONFLICT %0d, expected %0d",
                            addrs[i],
                            read_op.setup_cycle - write_op.cycle,
                            read_op.cycle - write_op.cycle,
                            read_op.rdata[ST_MAP_CONFLICT],
                            expected
                            ));
      end
    end
  end
  stk_tb_log::info($sformatf("apb_setup_value: %0d map writes, STATUS set up at W + 1 to W + 4",
                             2 * 4 * addrs.size()));
  env.quiesce();
endtask
