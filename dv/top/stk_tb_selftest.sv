// ============================================================================
// stk_tb_selftest.sv
// Self-test of the testbench models, no design
// ============================================================================

`timescale 1ps / 1ps

module stk_tb_selftest;

  import stk_pkg::*;
  import stk_tb_pkg::*;

  int unsigned failures;
  int unsigned checks;
  stk_tb_rng   rng;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("ERROR   selftest: %s", what);
    end
  endfunction

  // Runs with errors captured and checks that one of them names the rule.
  function automatic void expect_caught(string rule, string what);
    bit found;
    found = 0;
    foreach (stk_tb_log::captured[i]) begin
      for (int k = 0; k + rule.len() <= stk_tb_log::captured[i].len(); k++) begin
        if (stk_tb_log::captured[i].substr(k, k + rule.len() - 1) == rule) found = 1;
      end
    end
    checks++;
    if (!found) begin
      failures++;
      $display("ERROR   selftest: %s: no error naming '%s' (%0d captured)", what, rule,
               stk_tb_log::captured.size());
      foreach (stk_tb_log::captured[i]) $display("        %s", stk_tb_log::captured[i]);
    end
    stk_tb_log::captured.delete();
  endfunction

  function automatic void expect_clean(string what);
    checks++;
    if (stk_tb_log::captured.size() != 0) begin
      failures++;
      $display("ERROR   selftest: %s: unexpected errors", what);
      foreach (stk_tb_log::captured[i]) $display("        %s", stk_tb_log::captured[i]);
    end
    stk_tb_log::captured.delete();
  endfunction

  // ---- RS reference ------------------------------------------------------------

  task automatic test_rs();
    for (int n = 0; n < 200; n++) begin
      stk_data_t   a;
      stk_data_t   b;
      stk_word_t   word;
      int unsigned lane;
      a = rng.data();
      b = rng.data();
      word = stk_tb_rs::encode(a);
      expect_true(stk_tb_rs::is_codeword(word), "encoded word is a codeword");
      expect_true(word[DATA_W-1:0] == a, "code is systematic");
      expect_true(stk_tb_rs::encode(a ^ b) == (word ^ stk_tb_rs::encode(b)), "code is linear");
      lane = rng.below(SYMBOLS);
      word[lane*8+:8] = word[lane*8+:8] ^ 8'(rng.range(1, 255));
      expect_true(!stk_tb_rs::is_codeword(word), "one symbol error is seen");
    end
    test_rs_vectors();
    begin
      bit        [7:0][7:0] syndrome;
      stk_data_t            data;
      syndrome = stk_tb_rs::syndromes(stk_tb_rs::poison_pattern);
      expect_true(syndrome == 64'h01_00_00_00_00_00_00_00, "poison pattern has S1..S7 = 0, S8 = 1");
      data = rng.data();
      expect_true(stk_tb_rs::is_poisoned(stk_tb_rs::poison(data)), "poisoned line is recognized");
      expect_true(!stk_tb_rs::is_codeword(stk_tb_rs::poison(data)), "poisoned line is no codeword");
      expect_true(!stk_tb_rs::is_poisoned(stk_tb_rs::encode(data)), "codeword is not poisoned");
    end
    // a nonzero word of weight 8 or less is never a codeword (distance 9)
    for (int n = 0; n < 200; n++) begin
      stk_word_t word;
      word = '0;
      for (int k = 0; k < 8; k++) word[rng.below(SYMBOLS)*8+:8] = 8'(rng.range(1, 255));
      expect_true(!stk_tb_rs::is_codeword(word), "weight 8 word is not a codeword");
    end
  endtask

  // Vectors from galois; a missing file fails the self-test.
  task automatic test_rs_vectors();
    string path;
    string text;
    int    handle;
    int    count;
    if (!$value$plusargs("rs_vectors=%s", path)) path = "dv/tests/cases/rs_vectors.txt";
    handle = $fopen(path, "r");
    expect_true(handle != 0, {"RS vector file ", path, " opened"});
    if (handle == 0) return;
    count = 0;
    while ($fgets(
        text, handle
    ) > 0) begin
      bit        [ DATA_W-1:0] raw_data;
      bit        [CHECK_W-1:0] raw_check;
      stk_data_t               data;
      stk_word_t               word;
      if (text.len() == 0 || text[0] == "#") continue;
      if ($sscanf(text, "%h %h", raw_data, raw_check) != 2) begin
        expect_true(0, {"RS vector line parsed: ", text});
        continue;
      end
      for (int k = 0; k < 64; k++) data[k*8+:8] = raw_data[(63-k)*8+:8];
      word = stk_tb_rs::encode(data);
      for (int j = 0; j < 8; j++) begin
        expect_true(word[DATA_W+j*8+:8] == raw_check[(7-j)*8+:8], $sformatf(
                    "vector %0d check byte %0d equals galois", count, j));
      end
      count++;
    end
    $fclose(handle);
    expect_true(count == 64, $sformatf("64 RS vectors read (%0d)", count));
  endtask

  // ---- Address map ---------------------------------------------------------------

  task automatic test_map();
    stk_tb_setup setup;
    stk_tb_map   map;
    bit          seen  [longint unsigned];
    setup = new();
    map   = new(setup);
    setup.shared_windows(12);
    setup.xor_en = 1;
    setup.tenant[2].channel_mask = 2'b01;
    setup.tenant[2].channel_value = 2'b01;
    setup.tenant[2].bank_mask = 4'b1010;
    setup.tenant[2].bank_value = 4'b1000;
    for (int t = 0; t < 3; t++) begin
      seen.delete();
      for (longint unsigned offset = 0; offset < 4096; offset++) begin
        stk_tb_phys_t    phys;
        longint unsigned line;
        longint unsigned cell_index;
        phys = map.decode_line(t, setup.tenant[t].base_line + offset);
        cell_index = (longint'(phys.channel) << 32) |
            stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
        expect_true(!seen.exists(cell_index), $sformatf(
                    "tenant %0d offset %0d maps to a used cell", t, offset));
        seen[cell_index] = 1;
        expect_true(map.encode_line(
                    t, phys.channel, phys.bank_group, phys.bank, phys.row_offset, phys.column, line
                    ) && line == setup.tenant[t].base_line + offset,
                    "inverse map gives the line back");
        if (t == 2) begin
          expect_true(phys.channel[0] == 1 && phys.bank_group[1] == 1 && phys.bank[1] == 0,
                      "confined bits hold their values");
        end
      end
    end
    expect_true(!map.decode_line(0, setup.tenant[0].base_line + 4096).in_window, "window end");
    expect_true(map.rows_of(2) == 32, "rows of a confined tenant");
  endtask

  // ---- PHY timing checker --------------------------------------------------------

  function automatic stk_tb_cmd_t cmd(stk_tb_kind_e kind, longint t, int unsigned bank,
                                      int unsigned addr = 0);
    stk_tb_cmd_t value;
    value       = stk_tb_no_cmd();
    value.valid = 1;
    value.kind  = kind;
    value.t     = t;
    value.cycle = t / 4;
    value.slot  = t % 4;
    value.bank  = bank;
    value.addr  = addr;
    return value;
  endfunction

  function automatic stk_tb_phy_chan fresh(stk_tb_setup setup);
    stk_tb_phy_chan chan;
    setup.init_len = 0;
    chan = new(0, 5, setup);
    chan.trained();
    chan.run_from_cycle = 0;
    return chan;
  endfunction

  task automatic test_phy();
    stk_tb_setup    setup;
    stk_tb_phy_chan chan;
    stk_tb_timing_t changed;
    stk_tb_timing_t first_set;
    stk_tb_timing_t second_set;
    stk_phy_cmd_t   phy_cmd;
    stk_phy_wdata_t wdata;
    stk_phy_rdata_t rdata;
    setup = new();

    // legal row cycle
    chan  = fresh(setup);
    chan.command(cmd(K_ACT, 0, 0, 7));
    chan.command(cmd(K_RD, 20, 0, 3));
    chan.command(cmd(K_PRE, 45, 0));
    chan.command(cmd(K_ACT, 65, 0, 8));
    chan.command(cmd(K_ACT, 71, 4, 8));
    chan.command(cmd(K_ACT, 80, 5, 8));
    chan.command(cmd(K_WR, 94, 5, 1));
    chan.command(cmd(K_WRA, 98, 5, 2));
    chan.command(cmd(K_ACT, 98 + 32 + 20, 5, 9));
    expect_clean("legal command stream");

    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 0, 7));
    chan.command(cmd(K_RD, 19, 0, 3));
    expect_caught("T_RCD_RD", "RD one clock early");
    chan.command(cmd(K_ACT, 25, 0, 7));
    expect_caught("ACT to an open bank", "ACT to an open bank");
    chan.command(cmd(K_PRE, 44, 0));
    expect_caught("T_RAS", "PRE before T_RAS");
    chan.command(cmd(K_ACT, 64, 0, 1));
    expect_caught("T_RC", "ACT before T_RC");
    chan.command(cmd(K_RD, 200, 3, 0));
    expect_caught("no open row", "RD to a closed bank");
    chan.command(cmd(K_ACT, 300, 1, 0));
    chan.command(cmd(K_ACT, 306, 2, 0));
    expect_caught("T_RRD_L", "ACT to ACT in one bank group");
    chan.command(cmd(K_REFAB, 400, 0));
    expect_caught("not precharged", "REFAB with banks open");

    // auto-precharge counts as a PRE at its first legal clock (46 here)
    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 0, 7));
    chan.command(cmd(K_RDA, 40, 0, 3));
    chan.command(cmd(K_ACT, 65, 0, 8));
    expect_caught("T_RP PRE to ACT", "ACT too soon after RDA");
    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 0, 7));
    chan.command(cmd(K_RDA, 40, 0, 3));
    chan.command(cmd(K_ACT, 66, 0, 8));
    expect_clean("ACT after RDA at T_RP");
    chan.command(cmd(K_RD, 66 + 20, 0, 1));
    chan.command(cmd(K_WR, 66 + 20 + 15, 0, 1));
    expect_caught("T_RD2WR", "WR too soon after RD");
    chan.command(cmd(K_RD, 66 + 20 + 16 + 13, 1, 1));
    expect_caught("no open row", "RD to a closed bank after WR");

    // four-activate window, widened so that T_RRD_S allows five
    setup.timing[T_FAW] = 30;
    chan = fresh(setup);
    for (int i = 0; i < 5; i++) chan.command(cmd(K_ACT, i * 6, i * 4 % 16 + i / 4, 0));
    expect_caught("T_FAW", "fifth ACT inside the window");
    setup.timing[T_FAW] = TIMING_REFERENCE[T_FAW];

    // refresh
    chan = fresh(setup);
    chan.command(cmd(K_REFAB, 0, 0));
    chan.command(cmd(K_ACT, 503, 0, 1));
    expect_caught("T_RFC_AB", "ACT inside T_RFC_AB");
    chan.command(cmd(K_PRE, 600, 0));
    chan.command(cmd(K_REFPB, 610, 0));
    expect_caught("T_RP PRE to REFPB", "REFPB too soon after PRE");
    chan.command(cmd(K_REFPB, 615, 1));
    expect_caught("T_RREFD", "REFPB to REFPB of another bank");

    // same cycle, two lanes: PRE and RD of one bank in one slot
    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 3, 7));
    phy_cmd = '0;
    phy_cmd.row = '{1'b1, ROW_PRE, 2'd0, 2'd3, 16'd0, 2'd1};
    phy_cmd.col = '{1'b1, COL_RD, 2'd0, 2'd3, 4'd2, 2'd1};
    wdata = '0;
    chan.sample(25, phy_cmd, wdata);
    expect_caught("no open row", "RD beside a PRE of its bank");

    // write data exactly WL after WR, read data RL after RD
    chan = fresh(setup);
    phy_cmd = '0;
    phy_cmd.row = '{1'b1, ROW_ACT, 2'd1, 2'd2, 16'd9, 2'd0};
    chan.sample(100, phy_cmd, wdata);
    phy_cmd = '0;
    phy_cmd.col = '{1'b1, COL_WR, 2'd1, 2'd2, 4'd5, 2'd0};
    chan.sample(104, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 105; c < 104 + setup.write_latency; c++) chan.sample(c, phy_cmd, wdata);
    wdata.valid = 1;
    wdata.data  = stk_tb_rs::encode(rng.data());
    chan.sample(104 + setup.write_latency, phy_cmd, wdata);
    expect_clean("write data at WL");
    phy_cmd.col = '{1'b1, COL_RD, 2'd1, 2'd2, 4'd5, 2'd0};
    wdata = '0;
    chan.sample(120, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 121; c <= 120 + setup.read_latency; c++) begin
      chan.drive(c, rdata);
      expect_true(rdata.valid == (c == 120 + setup.read_latency), "read-valid only at RL");
      if (rdata.valid) expect_true(rdata.data == stk_tb_rs::encode(wdata_value(chan)), "read data");
      chan.sample(c, phy_cmd, wdata);
    end
    expect_clean("read return at RL");
    phy_cmd.col = '{1'b1, COL_WR, 2'd1, 2'd2, 4'd6, 2'd0};
    chan.sample(140, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 141; c <= 140 + setup.write_latency; c++) chan.sample(c, phy_cmd, wdata);
    expect_caught("no write data", "missing write data");
    wdata.valid = 1;
    wdata.data  = rng.word();
    chan.sample(170, phy_cmd, wdata);
    expect_caught("no WR WL cycles before", "write data with no WR");

    // refresh owed past POSTPONE_MAX + 1
    setup.postpone_max = 1;
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    wdata = '0;
    for (longint c = 1; c < 5 * 1404; c++) chan.sample(c, phy_cmd, wdata);
    expect_caught("refresh owed 3", "refresh postponed too long");

    // per-bank refresh owed in REFPB commands, one credit every T_REFI / 16
    setup.refresh_per_bank = 1;
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    for (longint c = 1; c < 2 * 1404; c++) begin
      phy_cmd = '0;
      if (c % 80 == 0) begin
        phy_cmd.row = '{1'b1, ROW_REFPB, 2'((c / 320) % 4), 2'((c / 80) % 4), 16'd0, 2'd0};
      end
      chan.sample(c, phy_cmd, wdata);
    end
    expect_clean("one REFPB every 80 cycles");
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    phy_cmd = '0;
    for (longint c = 1; c < 400; c++) chan.sample(c, phy_cmd, wdata);
    expect_caught("per-bank refresh owed 4", "REFPB postponed too long");
    setup.refresh_per_bank = 0;
    setup.postpone_max = 8;

    // pull-in counted in credits of the mode, PULLIN_MAX 0: the first REFPB
    // credit lands at ceil(T_REFI / 64) = 88, the first REFAB one at 1404,
    // each taken one cycle early
    setup.pullin_max = 0;
    setup.refresh_per_bank = 1;
    pullin_case(setup, ROW_REFPB, 87, "REFPB at its credit with PULLIN_MAX 0");
    expect_clean("REFPB at its credit with PULLIN_MAX 0");
    pullin_case(setup, ROW_REFPB, 80, "REFPB before its credit");
    expect_caught("1 ahead, PULLIN_MAX is 0", "REFPB before its credit with PULLIN_MAX 0");
    setup.refresh_per_bank = 0;
    pullin_case(setup, ROW_REFAB, 1403, "REFAB at its credit");
    expect_clean("REFAB at its credit with PULLIN_MAX 0");
    pullin_case(setup, ROW_REFAB, 1300, "REFAB before its credit");
    expect_caught("1 ahead, PULLIN_MAX is 0", "REFAB before its credit with PULLIN_MAX 0");
    setup.pullin_max = 8;

    // PRE to a precharged bank, explicit or after an auto-precharge
    chan = fresh(setup);
    chan.command(cmd(K_PRE, 10, 2));
    expect_caught("to a precharged bank", "PRE to a closed bank");
    chan.command(cmd(K_ACT, 40, 2, 5));
    chan.command(cmd(K_RDA, 60, 2, 1));
    chan.command(cmd(K_PRE, 100, 2));
    expect_caught("to a precharged bank", "PRE after an RDA");

    // power-down: closed banks, spacing, nothing but PDX, T_CKE and T_XP
    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 4, 5));
    chan.command(cmd(K_PDE, 60, 0));
    expect_caught("not precharged", "PDE with a bank open");
    chan = fresh(setup);
    chan.command(cmd(K_ACT, 0, 4, 5));
    chan.command(cmd(K_PRE, 45, 4));
    chan.command(cmd(K_PDE, 64, 0));
    expect_caught("T_RP PRE to PDE or SRE", "PDE inside T_RP");
    chan = fresh(setup);
    chan.command(cmd(K_REFPB, 0, 3));
    chan.command(cmd(K_PDE, 229, 0));
    expect_caught("T_RFC_PB REFPB to PDE or SRE", "PDE inside T_RFC_PB");
    chan = fresh(setup);
    chan.command(cmd(K_PDE, 0, 0));
    chan.command(cmd(K_ACT, 4, 1, 1));
    expect_caught("while in power-down", "ACT in power-down");
    chan = fresh(setup);
    chan.command(cmd(K_PDE, 0, 0));
    chan.command(cmd(K_PDX, 7, 0));
    expect_caught("T_CKE PDE to PDX", "PDX inside T_CKE");
    chan.command(cmd(K_ACT, 17, 1, 1));
    expect_caught("T_XP", "ACT inside T_XP");
    chan = fresh(setup);
    chan.command(cmd(K_PDE, 0, 0));
    chan.command(cmd(K_PDX, 8, 0));
    chan.command(cmd(K_ACT, 19, 1, 1));
    expect_clean("power-down entry and exit at the limits");

    // self-refresh: T_CKESR, nothing but SRX, T_XS
    chan = fresh(setup);
    chan.command(cmd(K_SRE, 0, 0));
    chan.command(cmd(K_SRX, 10, 0));
    expect_caught("T_CKESR", "SRX inside T_CKESR");
    chan.command(cmd(K_ACT, 528, 1, 1));
    expect_caught("T_XS", "ACT inside T_XS");
    chan = fresh(setup);
    chan.command(cmd(K_SRE, 0, 0));
    chan.command(cmd(K_REFAB, 40, 0));
    expect_caught("while in self-refresh", "REFAB in self-refresh");
    chan = fresh(setup);
    chan.command(cmd(K_PDX, 0, 0));
    expect_caught("outside power-down", "PDX while active");
    chan.command(cmd(K_SRX, 40, 0));
    expect_caught("outside self-refresh", "SRX while active");

    // time in self-refresh owes no refresh, time in power-down does
    setup.postpone_max = 1;
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    phy_cmd = '0;
    wdata = '0;
    phy_cmd.row = '{1'b1, ROW_SRE, 2'd0, 2'd0, 16'd0, 2'd0};
    chan.sample(10, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 11; c < 8 * 1404; c++) chan.sample(c, phy_cmd, wdata);
    phy_cmd.row = '{1'b1, ROW_SRX, 2'd0, 2'd0, 16'd0, 2'd0};
    chan.sample(8 * 1404, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 8 * 1404 + 1; c < 8 * 1404 + 1400; c++) chan.sample(c, phy_cmd, wdata);
    expect_clean("self-refresh over eight T_REFI");
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    phy_cmd.row = '{1'b1, ROW_PDE, 2'd0, 2'd0, 16'd0, 2'd0};
    chan.sample(10, phy_cmd, wdata);
    phy_cmd = '0;
    for (longint c = 11; c < 5 * 1404; c++) chan.sample(c, phy_cmd, wdata);
    expect_caught("refresh owed 3", "refresh owed across power-down");
    setup.postpone_max = 8;

    // timing commit: the new set in force before the old one is an error
    changed = TIMING_REFERENCE;
    changed[T_RC] = 100;
    changed[T_RCD_RD] = 10;
    chan = fresh(setup);
    chan.open_commit(changed);
    chan.command(cmd(K_ACT, 0, 2, 1));
    chan.command(cmd(K_RD, 12, 2, 0));
    chan.command(cmd(K_ACT, 100, 0, 1));
    chan.command(cmd(K_PRE, 150, 0));
    chan.command(cmd(K_ACT, 170, 0, 2));
    expect_caught("old timing used after new timing", "commit order reversed");
    chan = fresh(setup);
    chan.open_commit(changed);
    chan.command(cmd(K_ACT, 100, 0, 1));
    chan.command(cmd(K_PRE, 150, 0));
    chan.command(cmd(K_ACT, 170, 0, 2));
    chan.command(cmd(K_ACT, 300, 2, 1));
    chan.command(cmd(K_RD, 312, 2, 0));
    expect_clean("commit applied between two commands");
    chan.close_commit(78);
    chan.command(cmd(K_PRE, 400, 0));
    chan.command(cmd(K_ACT, 420, 0, 3));
    chan.command(cmd(K_PRE, 490, 0));
    chan.command(cmd(K_ACT, 515, 0, 3));
    expect_caught("T_RC ACT to ACT same bank (100", "new T_RC after the commit");

    // an ACT that meets only the old set after TIMING_PENDING read clear
    chan = fresh(setup);
    chan.open_commit(changed);
    chan.command(cmd(K_ACT, 100, 0, 1));
    chan.command(cmd(K_PRE, 150, 0));
    chan.command(cmd(K_ACT, 170, 0, 2));
    chan.close_commit(41);
    expect_caught("misses the last set", "old set after TIMING_PENDING read clear");

    // two commits in one window: the first set lengthens T_RC and shortens
    // T_RCD_WR, the second shortens T_RCD_RD. The first set may be skipped,
    // but a command that meets only it after the second is an error.
    first_set = TIMING_REFERENCE;
    first_set[T_RC] = 100;
    first_set[T_RCD_WR] = 6;
    second_set = TIMING_REFERENCE;
    second_set[T_RCD_RD] = 10;
    chan = fresh(setup);
    chan.open_commit(first_set);
    chan.open_commit(second_set);
    chan.command(cmd(K_ACT, 0, 2, 1));
    chan.command(cmd(K_RD, 12, 2, 0));
    expect_clean("second commit, the first set skipped");
    chan.command(cmd(K_ACT, 100, 0, 1));
    chan.command(cmd(K_WR, 108, 0, 0));
    expect_caught("timing set 1 used after set 2", "first set after the second");
    chan = fresh(setup);
    chan.open_commit(first_set);
    chan.open_commit(second_set);
    chan.command(cmd(K_ACT, 0, 2, 1));
    chan.command(cmd(K_WR, 8, 2, 0));
    chan.command(cmd(K_ACT, 100, 0, 1));
    chan.command(cmd(K_RD, 112, 0, 0));
    expect_clean("second commit, both sets in order");
    chan.command(cmd(K_ACT, 300, 3, 1));
    chan.command(cmd(K_RD, 305, 3, 0));
    expect_caught("meets none of the timing sets", "command that meets no set of the window");
  endtask

  // One refresh at a given cycle after the interval start, then quiet
  function automatic void pullin_case(stk_tb_setup setup, stk_row_op_e op, longint at, string what);
    stk_tb_phy_chan chan;
    stk_phy_cmd_t   phy_cmd;
    stk_phy_wdata_t wdata;
    chan = fresh(setup);
    chan.start_refresh(0, 0);
    wdata = '0;
    for (longint c = 1; c < at + 20; c++) begin
      phy_cmd = '0;
      if (c == at) phy_cmd.row = '{1'b1, op, 2'd0, 2'd0, 16'd0, 2'd0};
      chan.sample(c, phy_cmd, wdata);
    end
  endfunction

  function automatic stk_data_t wdata_value(stk_tb_phy_chan chan);
    return chan.memory[stk_tb_key(1, 2, 9, 5)][DATA_W-1:0];
  endfunction

  // ---- Scoreboard ------------------------------------------------------------------

  function automatic stk_tb_axi_txn txn(stk_tb_map map, int unsigned port, bit write,
                                        longint unsigned line, int unsigned partial = 0);
    stk_tb_axi_txn value;
    value = new();
    value.port = port;
    value.write = write;
    value.user = 0;
    value.addr = line << 6;
    value.size = 6;
    value.burst = AXI_BURST_INCR;
    value.plan(map, rng, partial);
    return value;
  endfunction

  function automatic void read(stk_tb_sb sb, stk_tb_axi_txn value, stk_data_t data, stk_resp_e resp,
                               longint cycle);
    stk_axi_r_t r;
    r.id   = 0;
    r.data = data;
    r.resp = resp;
    r.last = 1;
    sb.read_beat(value, 0, r, cycle);
    sb.read_done(value);
  endfunction

  task automatic test_sb();
    stk_tb_setup     setup;
    stk_tb_map       map;
    stk_tb_stats     stats;
    stk_tb_sb        sb;
    stk_tb_axi_txn   w1;
    stk_tb_axi_txn   w2;
    stk_tb_axi_txn   w3;
    stk_tb_axi_txn   r;
    longint unsigned line;
    stk_data_t       fresh_data;
    stk_tb_phys_t    phys;
    setup = new();
    map = new(setup);
    stats = new();
    sb = new(map, stats);
    line = setup.tenant[0].base_line + 77;
    phys = map.decode_line(0, line);
    fresh_data = stk_tb_background(phys.channel,
                                   stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column));

    r = txn(map, 0, 0, line);
    sb.ar_accept(r, 1);
    read(sb, r, fresh_data, RESP_OKAY, 5);
    expect_clean("fresh line reads its background");

    w1 = txn(map, 0, 1, line);
    sb.aw_accept(w1, 10);
    sb.write_line(w1, 0, 12);
    sb.write_response(w1, RESP_OKAY, 20);
    sb.end_cycle(20);
    expect_true(sb.open_writes() == 0, "a lone write settles in the cycle of its B");
    r = txn(map, 1, 0, line);
    sb.ar_accept(r, 25);
    read(sb, r, fresh_data, RESP_OKAY, 30);
    expect_caught("read data mismatch", "old data after B");
    r = txn(map, 1, 0, line);
    sb.ar_accept(r, 25);
    read(sb, r, w1.lines[0].data, RESP_OKAY, 30);
    expect_clean("new data after B");

    // write in flight from another port: either value
    w2 = txn(map, 1, 1, line);
    sb.aw_accept(w2, 30);
    sb.write_line(w2, 0, 31);
    r = txn(map, 2, 0, line);
    sb.ar_accept(r, 32);
    read(sb, r, w2.lines[0].data, RESP_OKAY, 40);
    r = txn(map, 2, 0, line);
    sb.ar_accept(r, 32);
    read(sb, r, w1.lines[0].data, RESP_OKAY, 40);
    expect_clean("order free while B is outstanding");
    sb.write_response(w2, RESP_OKAY, 41);
    sb.end_cycle(42);
    r = txn(map, 2, 0, line);
    sb.ar_accept(r, 45);
    read(sb, r, w1.lines[0].data, RESP_OKAY, 50);
    expect_caught("read data mismatch", "superseded data after the second B");

    // a read in flight sees a write that arrives later
    r = txn(map, 3, 0, line);
    sb.ar_accept(r, 60);
    w3 = txn(map, 0, 1, line, 100);
    sb.aw_accept(w3, 61);
    sb.write_line(w3, 0, 62);
    begin
      stk_data_t merged;
      merged = w2.lines[0].data;
      for (int lane = 0; lane < STRB_W; lane++) begin
        if (w3.lines[0].mask[lane]) merged[lane*8+:8] = w3.lines[0].data[lane*8+:8];
      end
      read(sb, r, merged, RESP_OKAY, 70);
      expect_clean("partial write arriving during a read");
      sb.write_response(w3, RESP_OKAY, 71);
      sb.end_cycle(72);
      r = txn(map, 3, 0, line);
      sb.ar_accept(r, 80);
      read(sb, r, merged, RESP_OKAY, 85);
      expect_clean("merged line after the partial write");
    end

    // poisoned line: SLVERR until a full write
    sb.mark_uncorrectable(0, line);
    r = txn(map, 0, 0, line);
    sb.ar_accept(r, 90);
    read(sb, r, fresh_data, RESP_OKAY, 95);
    expect_caught("OKAY on beat 0 of a poisoned line", "OKAY from a poisoned line");
    w1 = txn(map, 0, 1, line, 100);
    sb.aw_accept(w1, 100);
    sb.write_line(w1, 0, 101);
    sb.write_response(w1, RESP_OKAY, 102);
    sb.end_cycle(103);
    r = txn(map, 0, 0, line);
    sb.ar_accept(r, 110);
    read(sb, r, fresh_data, RESP_SLVERR, 115);
    expect_clean("SLVERR after a partial write to a poisoned line");
    w1 = txn(map, 0, 1, line);
    sb.aw_accept(w1, 120);
    sb.write_line(w1, 0, 121);
    sb.write_response(w1, RESP_OKAY, 122);
    sb.end_cycle(123);
    r = txn(map, 0, 0, line);
    sb.ar_accept(r, 130);
    read(sb, r, w1.lines[0].data, RESP_SLVERR, 135);
    expect_caught("SLVERR on beat 0", "SLVERR after a full write");

    // writes in flight at a reset leave the line unknown
    sb.quiet_point();
    w1 = txn(map, 0, 1, line + 1);
    sb.aw_accept(w1, 140);
    sb.host_reset();
    r = txn(map, 0, 0, line + 1);
    sb.ar_accept(r, 150);
    read(sb, r, rng.data(), RESP_SLVERR, 155);
    expect_clean("unknown line after a reset");
    r = txn(map, 0, 0, line);
    sb.ar_accept(r, 160);
    read(sb, r, w1.lines[0].data, RESP_OKAY, 165);
    expect_caught("read data mismatch", "settled line keeps its value across a reset");

    // DECERR outside the window
    r = txn(map, 0, 0, setup.tenant[0].base_line - 1);
    sb.ar_accept(r, 170);
    read(sb, r, fresh_data, RESP_OKAY, 175);
    expect_caught("expected DECERR", "OKAY outside the window");
  endtask

  // ---- Main ------------------------------------------------------------------------

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    // Static members start random under +verilator+rand+reset, so each
    // is given its starting value here.
    stk_tb_rs::ready = 0;
    stk_tb_log::errors = 0;
    stk_tb_log::capture = 0;
    stk_tb_axi_txn::next_serial = 0;
    stk_tb_rs::build();
    stk_tb_log::capture = 1;
    test_rs();
    test_map();
    test_phy();
    test_sb();
    if (failures != 0) begin
      $display("FAIL: selftest, %0d of %0d checks failed", failures, checks);
      $fatal(1, "FAIL");
    end
    $display("PASS: selftest, %0d checks", checks);
    $finish;
  end

endmodule
