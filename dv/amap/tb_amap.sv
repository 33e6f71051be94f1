// ============================================================================
// tb_amap.sv
// Address map testbench with a bit-level reference
// ============================================================================

module tb_amap;

  import stk_pkg::*;

  localparam int unsigned LATENCY = stk_amap_pkg::AMAP_LATENCY;
  localparam int unsigned FIELD_BITS = 16;
  localparam int unsigned HIGH_BITS = 9;
  localparam int unsigned RANDOM_LOOKUPS = 40000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  typedef struct packed {
    logic [15:0] serial;
    logic [15:0] payload;
  } side_t;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            valid;
  stk_line_addr_t  line;
  stk_tenant_t     tenant;
  side_t           side;
  stk_map_cfg_t    map_cfg;
  stk_tenant_cfg_t tenant_cfg   [NUM_TENANTS];
  logic            valid_out;
  stk_phys_addr_t  phys;
  logic            in_window;
  side_t           side_out;

  always #5 clk = ~clk;

  stk_amap #(
      .CFG   (STK_CFG_AXI),
      .side_t(side_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .valid_i     (valid),
      .line_i      (line),
      .tenant_i    (tenant),
      .side_i      (side),
      .map_cfg_i   (map_cfg),
      .tenant_cfg_i(tenant_cfg),
      .valid_o     (valid_out),
      .phys_o      (phys),
      .in_window_o (in_window),
      .side_o      (side_out)
  );

  // ==========================================================================
  // Reference map, written from the specification bit by bit
  // ==========================================================================

  typedef struct {
    bit             in_window;
    stk_phys_addr_t phys;
    side_t          side;
  } expect_t;

  function automatic expect_t reference(stk_line_addr_t addr, stk_map_cfg_t map,
                                        stk_tenant_cfg_t cfg);
    expect_t result;
    longint unsigned offset;
    longint unsigned base_bits;
    bit consumed[FIELD_BITS];
    bit row_bits[$];
    int unsigned row_value;
    int unsigned bank_id;
    bit [1:0] channel;
    bit [3:0] column;
    int unsigned win;

    win = int'(cfg.win_log2);
    offset = longint'(addr) & ((64'd1 << win) - 1);
    base_bits = longint'(addr) >> win;
    result.in_window = cfg.enable && ((base_bits << win) == longint'(cfg.win_base));

    foreach (consumed[i]) consumed[i] = 0;

    for (int k = 0; k < 4; k++) begin
      column[k] = offset[int'(map.col_sel[k])];
      consumed[map.col_sel[k]] = 1;
    end
    for (int k = 0; k < 2; k++) begin
      if (cfg.channel_mask[k]) begin
        channel[k] = cfg.channel_value[k];
      end else begin
        channel[k] = offset[int'(map.channel_sel[k])];
        consumed[map.channel_sel[k]] = 1;
      end
    end
    bank_id = 0;
    for (int k = 0; k < 2; k++) begin
      if (cfg.bank_mask[k]) begin
        bank_id[k] = cfg.bank_value[k];
      end else begin
        bank_id[k] = offset[int'(map.bank_sel[k])];
        consumed[map.bank_sel[k]] = 1;
      end
      if (cfg.bank_mask[2+k]) begin
        bank_id[2+k] = cfg.bank_value[2+k];
      end else begin
        bank_id[2+k] = offset[int'(map.bank_group_sel[k])];
        consumed[map.bank_group_sel[k]] = 1;
      end
    end

    for (int i = 0; i < FIELD_BITS; i++) begin
      if (!consumed[i]) row_bits.push_back(offset[i]);
    end
    for (int i = 0; i < HIGH_BITS; i++) begin
      row_bits.push_back(offset[FIELD_BITS+i]);
    end
    row_value = 0;
    for (int j = 0; j < row_bits.size() && j < 32; j++) begin
      row_value[j] = row_bits[j];
    end

    if (map.xor_en) begin
      for (int k = 0; k < 2; k++) begin
        if (!cfg.bank_mask[k]) bank_id[k] ^= row_value[k];
        if (!cfg.bank_mask[2+k]) bank_id[2+k] ^= row_value[2+k];
      end
    end

    result.phys.channel    = channel;
    result.phys.bank_group = bank_id[3:2];
    result.phys.bank       = bank_id[1:0];
    result.phys.column     = column;
    result.phys.row        = ROW_W'(int'(cfg.row_base) + row_value);
    return result;
  endfunction

  // ==========================================================================
  // Lookup pipeline and checking
  // ==========================================================================

  expect_t expected_q[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  logic [15:0] serial = '0;

  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      expect_t exp_item;
      if (expected_q.size() == 0) begin
        $display("FAIL: output with no lookup outstanding");
        errors++;
      end else begin
        exp_item = expected_q.pop_front();
        if (in_window !== exp_item.in_window ||
            (exp_item.in_window && phys !== exp_item.phys)) begin
          if (errors < 10) begin
            $display("FAIL: map mismatch got win=%0d %p expected win=%0d %p", in_window, phys,
                     exp_item.in_window, exp_item.phys);
          end
          errors++;
        end
        if (side_out !== exp_item.side) begin
          if (errors < 10) begin
            $display("FAIL: side payload got %h expected %h", side_out, exp_item.side);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  // Results of the directed checks, collected in lookup order
  expect_t result_q[$];

  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      expect_t r;
      r.in_window = in_window;
      r.phys = phys;
      result_q.push_back(r);
    end
  end

  // Inputs change on the falling edge, away from the sampling edge
  task automatic lookup(stk_line_addr_t addr, stk_tenant_t t);
    expect_t exp_item;
    @(negedge clk);
    valid  = 1'b1;
    line   = addr;
    tenant = t;
    side   = {serial, 16'($urandom)};
    serial++;
    exp_item = reference(addr, map_cfg, tenant_cfg[t]);
    exp_item.side = side;
    expected_q.push_back(exp_item);
  endtask

  // A cycle without a lookup, with a side payload that must not be taken
  task automatic bubble();
    @(negedge clk);
    valid = 1'b0;
    side  = side_t'($urandom);
  endtask

  task automatic drain();
    @(negedge clk);
    valid = 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // Register writes take effect one cycle later
  task automatic settle();
    @(negedge clk);
    valid = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // ==========================================================================
  // Configuration helpers
  // ==========================================================================

  // Selects are a random choice of distinct bits below the limit
  function automatic stk_map_cfg_t random_map(bit xor_en, int unsigned limit = FIELD_BITS);
    stk_map_cfg_t m;
    int unsigned  bits[$];
    for (int unsigned i = 0; i < limit; i++) bits.push_back(i);
    bits.shuffle();
    for (int k = 0; k < 4; k++) m.col_sel[k] = MAP_SEL_W'(bits[k]);
    for (int k = 0; k < 2; k++) m.channel_sel[k] = MAP_SEL_W'(bits[4+k]);
    for (int k = 0; k < 2; k++) m.bank_group_sel[k] = MAP_SEL_W'(bits[6+k]);
    for (int k = 0; k < 2; k++) m.bank_sel[k] = MAP_SEL_W'(bits[8+k]);
    m.xor_en = xor_en;
    return m;
  endfunction

  function automatic stk_map_cfg_t reset_map(bit xor_en);
    stk_map_cfg_t m;
    m.col_sel        = {4'd3, 4'd2, 4'd1, 4'd0};
    m.channel_sel    = {4'd5, 4'd4};
    m.bank_group_sel = {4'd7, 4'd6};
    m.bank_sel       = {4'd9, 4'd8};
    m.xor_en         = xor_en;
    return m;
  endfunction

  function automatic stk_tenant_cfg_t make_tenant(
      stk_line_addr_t base, int unsigned log2, bit [1:0] ch_mask, bit [1:0] ch_value,
      bit [3:0] bk_mask, bit [3:0] bk_value, int unsigned row_base);
    stk_tenant_cfg_t c;
    c.enable        = 1'b1;
    c.win_base      = base;
    c.win_log2      = WIN_LOG2_W'(log2);
    c.channel_mask  = ch_mask;
    c.channel_value = ch_value;
    c.bank_mask     = bk_mask;
    c.bank_value    = bk_value;
    c.row_base      = ROW_W'(row_base);
    return c;
  endfunction

  // Row count as the specification's conflict rule states it: WIN_LOG2 less
  // the consumed selects below WIN_LOG2
  function automatic int unsigned rows_of(stk_tenant_cfg_t c);
    int unsigned consumed = 0;
    for (int k = 0; k < 4; k++) consumed += int'(int'(map_cfg.col_sel[k]) < int'(c.win_log2));
    for (int k = 0; k < 2; k++) begin
      consumed += int'(!c.channel_mask[k] && int'(map_cfg.channel_sel[k]) < int'(c.win_log2));
      consumed += int'(!c.bank_mask[k] && int'(map_cfg.bank_sel[k]) < int'(c.win_log2));
      consumed += int'(!c.bank_mask[2+k] && int'(map_cfg.bank_group_sel[k]) < int'(c.win_log2));
    end
    return 1 << (int'(c.win_log2) - int'(consumed));
  endfunction

  // Rows the map can reach: every offset bit below WIN_LOG2 that no field
  // consumes becomes a row bit
  function automatic int unsigned rows_reached(stk_map_cfg_t m, stk_tenant_cfg_t c);
    int unsigned win;
    int unsigned used;
    bit consumed[FIELD_BITS];
    win = int'(c.win_log2);
    foreach (consumed[i]) consumed[i] = 0;
    for (int k = 0; k < 4; k++) consumed[m.col_sel[k]] = 1;
    for (int k = 0; k < 2; k++) begin
      if (!c.channel_mask[k]) consumed[m.channel_sel[k]] = 1;
      if (!c.bank_mask[k]) consumed[m.bank_sel[k]] = 1;
      if (!c.bank_mask[2+k]) consumed[m.bank_group_sel[k]] = 1;
    end
    used = 0;
    foreach (consumed[i]) if (consumed[i] && i < win) used++;
    return 1 << (win - used);
  endfunction

  function automatic bit in_cells(stk_tenant_cfg_t c, stk_phys_addr_t p);
    bit [3:0] bank_id;
    bank_id = {p.bank_group, p.bank};
    return ((p.channel & c.channel_mask) == (c.channel_value & c.channel_mask)) &&
        ((bank_id & c.bank_mask) == (c.bank_value & c.bank_mask));
  endfunction

  function automatic longint unsigned phys_key(stk_phys_addr_t p);
    return longint'(p);
  endfunction

  task automatic check(bit condition, string what);
    if (!condition) begin
      $display("FAIL: %s", what);
      errors++;
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every offset of a window maps to a distinct line in the tenant's own cells
  // and rows, and the DUT agrees with the reference on each.
  task automatic test_bijection(stk_map_cfg_t m, stk_tenant_cfg_t c, string name);
    bit seen[longint unsigned];
    int unsigned lines;
    int unsigned rows;
    map_cfg = m;
    tenant_cfg[3] = c;
    settle();
    result_q.delete();
    lines = 1 << int'(c.win_log2);
    for (int unsigned o = 0; o < lines; o++) begin
      lookup(c.win_base | stk_line_addr_t'(o), 3'd3);
    end
    drain();
    rows = rows_reached(m, c);
    check(result_q.size() == lines, {name, ": result count"});
    if (rows != rows_of(c)) begin
      $display("  %s: the conflict rule counts %0d rows", name, rows_of(c));
    end
    foreach (result_q[i]) begin
      stk_phys_addr_t p;
      p = result_q[i].phys;
      check(result_q[i].in_window, {name, ": offset outside its own window"});
      check(!seen.exists(phys_key(p)), $sformatf("%s: offset %0d aliases", name, i));
      seen[phys_key(p)] = 1;
      check(in_cells(c, p), $sformatf("%s: offset %0d leaves the tenant's cells", name, i));
      check(int'(p.row) >= int'(c.row_base) && int'(p.row) < int'(c.row_base) + int'(rows),
            $sformatf("%s: offset %0d row %0d outside rows", name, i, p.row));
    end
    check(seen.num() == lines, {name, ": not one to one"});
    $display("  %s: %0d offsets, %0d rows per cell, distinct %0d", name, lines, rows, seen.num());
  endtask

  task automatic test_window_errors();
    stk_tenant_cfg_t c;
    stk_line_addr_t  base;
    map_cfg = reset_map(1'b0);
    base = stk_line_addr_t'(34'h0_0004_0000);
    c = make_tenant(base, 10, 2'b00, 2'b00, 4'b0000, 4'b0000, 100);
    tenant_cfg[5] = c;
    tenant_cfg[6] = c;
    tenant_cfg[6].enable = 1'b0;
    settle();
    result_q.delete();
    lookup(base, 3'd5);
    lookup(base + 1023, 3'd5);
    lookup(base - 1, 3'd5);
    lookup(base + 1024, 3'd5);
    lookup(base ^ (stk_line_addr_t'(1) << 33), 3'd5);
    lookup(base, 3'd6);
    lookup(base + 5, 3'd4);
    drain();
    check(result_q.size() == 7, "window: result count");
    check(result_q[0].in_window, "window: first line refused");
    check(result_q[1].in_window, "window: last line refused");
    check(!result_q[2].in_window, "window: line below accepted");
    check(!result_q[3].in_window, "window: line above accepted");
    check(!result_q[4].in_window, "window: far line accepted");
    check(!result_q[5].in_window, "window: disabled tenant accepted");
    check(!result_q[6].in_window, "window: other tenant's window accepted");
  endtask

  // With XOR on, two offsets one row apart land in different banks
  task automatic test_xor();
    stk_tenant_cfg_t c;
    stk_line_addr_t  base;
    base = stk_line_addr_t'(34'h0_0010_0000);
    c = make_tenant(base, 20, 2'b00, 2'b00, 4'b0000, 4'b0000, 0);
    tenant_cfg[2] = c;
    for (int x = 0; x < 2; x++) begin
      map_cfg = reset_map(x[0]);
      settle();
      result_q.delete();
      // Offset bit 10 is the lowest row-offset bit under the reset selects
      lookup(base, 3'd2);
      lookup(base | (stk_line_addr_t'(1) << 10), 3'd2);
      lookup(base | (stk_line_addr_t'(1) << 12), 3'd2);
      drain();
      check(result_q[0].phys.row + 1 == result_q[1].phys.row, "xor: row offset bit 0 order");
      check(result_q[0].phys.row + 4 == result_q[2].phys.row, "xor: row offset bit 2 order");
      if (x == 0) begin
        check(result_q[1].phys.bank == result_q[0].phys.bank, "xor off: bank moved with row");
        check(result_q[2].phys.bank_group == result_q[0].phys.bank_group,
              "xor off: bank group moved with row");
      end else begin
        check(result_q[1].phys.bank == (result_q[0].phys.bank ^ 2'b01),
              "xor on: bank bit 0 not hashed with row offset bit 0");
        check(result_q[2].phys.bank_group == (result_q[0].phys.bank_group ^ 2'b01),
              "xor on: bank group bit 0 not hashed with row offset bit 2");
      end
    end

    // A confined bank bit is never hashed
    c.bank_mask = 4'b0001;
    c.bank_value = 4'b0001;
    tenant_cfg[2] = c;
    map_cfg = reset_map(1'b1);
    settle();
    result_q.delete();
    for (int o = 0; o < 4096; o += 97) lookup(base + stk_line_addr_t'(o), 3'd2);
    drain();
    foreach (result_q[i]) check(result_q[i].phys.bank[0] == 1'b1, "xor: forced bank bit hashed");
  endtask

  // Two tenants that the conflict rule allows never meet on a line
  task automatic test_two_tenants(bit xor_en);
    bit owner[longint unsigned];
    stk_tenant_cfg_t a;
    stk_tenant_cfg_t b;
    int unsigned shared = 0;
    map_cfg = random_map(xor_en, 12);
    // A owns banks 0-7 of channel 1, B shares channel 1 banks 4-7 on higher rows
    a = make_tenant(stk_line_addr_t'(34'h0_0002_0000), 12, 2'b11, 2'b01, 4'b0000, 4'b0000, 10);
    a.bank_mask = 4'b1000;
    a.bank_value = 4'b0000;
    b = make_tenant(stk_line_addr_t'(34'h0_0003_0000), 12, 2'b01, 2'b01, 4'b1100, 4'b0100, 0);
    b.row_base = ROW_W'(10 + rows_of(a));
    tenant_cfg[0] = a;
    tenant_cfg[1] = b;
    settle();
    result_q.delete();
    for (int o = 0; o < 4096; o++) lookup(a.win_base + stk_line_addr_t'(o), 3'd0);
    for (int o = 0; o < 4096; o++) lookup(b.win_base + stk_line_addr_t'(o), 3'd1);
    drain();
    check(result_q.size() == 8192, "two tenants: result count");
    for (int i = 0; i < 4096; i++) owner[phys_key(result_q[i].phys)] = 1;
    for (int i = 4096; i < 8192; i++) begin
      if (owner.exists(phys_key(result_q[i].phys))) shared++;
    end
    check(shared == 0, $sformatf("two tenants: %0d lines shared", shared));
    check(owner.num() == 4096, "two tenants: tenant A aliases");
  endtask

  // The conflict rule's row count against the rows the map reaches, for
  // selects at or above WIN_LOG2. Tenant B starts where the rule says A ends.
  task automatic test_rule_rows();
    bit owner[longint unsigned];
    stk_tenant_cfg_t a;
    stk_tenant_cfg_t b;
    int unsigned shared = 0;
    map_cfg = reset_map(1'b0);
    map_cfg.channel_sel = {4'd13, 4'd12};
    map_cfg.col_sel = {4'd3, 4'd2, 4'd1, 4'd0};
    map_cfg.bank_group_sel = {4'd5, 4'd4};
    map_cfg.bank_sel = {4'd9, 4'd8};
    a = make_tenant(stk_line_addr_t'(34'h0_0002_0000), 12, 2'b00, 2'b00, 4'b0000, 4'b0000, 10);
    b = make_tenant(stk_line_addr_t'(34'h0_0003_0000), 12, 2'b00, 2'b00, 4'b0000, 4'b0000, 0);
    b.row_base = ROW_W'(10 + rows_of(a));
    tenant_cfg[0] = a;
    tenant_cfg[1] = b;
    settle();
    result_q.delete();
    for (int o = 0; o < 4096; o++) lookup(a.win_base + stk_line_addr_t'(o), 3'd0);
    for (int o = 0; o < 4096; o++) lookup(b.win_base + stk_line_addr_t'(o), 3'd1);
    drain();
    for (int i = 0; i < 4096; i++) owner[phys_key(result_q[i].phys)] = 1;
    for (int i = 4096; i < 8192; i++) begin
      if (owner.exists(phys_key(result_q[i].phys))) shared++;
    end
    $display("  rule rows %0d, reached rows %0d, lines shared %0d", rows_of(a), rows_reached(
             map_cfg, a), shared);
    check(shared == 0, $sformatf(
          "rule rows: tenants the conflict rule allows share %0d lines", shared));
  endtask

  task automatic test_random();
    for (int round = 0; round < 20; round++) begin
      map_cfg = random_map(round[0]);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        int unsigned log2;
        stk_line_addr_t base;
        log2 = $urandom_range(0, 25);
        base = stk_line_addr_t'({$urandom, $urandom}) & ~((stk_line_addr_t'(1) << log2) - 1);
        tenant_cfg[t] = make_tenant(
            base,
            log2,
            2'($urandom),
            2'($urandom),
            4'($urandom),
            4'($urandom),
            $urandom_range(
                0, 32767)
        );
        tenant_cfg[t].enable = ($urandom_range(0, 7) != 0);
      end
      settle();
      for (int i = 0; i < RANDOM_LOOKUPS / 20; i++) begin
        stk_tenant_t t;
        stk_line_addr_t addr;
        t = stk_tenant_t'($urandom);
        if ($urandom_range(0, 3) != 0) begin
          addr = tenant_cfg[t].win_base |
              (stk_line_addr_t'({$urandom, $urandom}) &
               ((stk_line_addr_t'(1) << tenant_cfg[t].win_log2) - 1));
        end else begin
          addr = stk_line_addr_t'({$urandom, $urandom});
        end
        if ($urandom_range(0, 3) == 0) begin
          bubble();
        end
        lookup(addr, t);
      end
      drain();
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    stk_map_cfg_t m;
    valid = 1'b0;
    line = '0;
    tenant = '0;
    side = '0;
    map_cfg = reset_map(1'b0);
    foreach (tenant_cfg[t]) tenant_cfg[t] = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    if ($test$plusargs("rule_rows")) begin
      $display("amap: conflict rule row count with selects above the window");
      test_rule_rows();
      drain();
      if (errors == 0) begin
        $display("PASS: test-amap-rule-rows");
        $finish;
      end else begin
        $display("FAIL: test-amap-rule-rows (%0d errors)", errors);
        $fatal(1);
      end
    end

    $display("amap: random lookups against the reference");
    test_random();

    $display("amap: confined windows are one to one");
    test_bijection(reset_map(1'b0), make_tenant(
                   stk_line_addr_t'(34'h0_0000_4000), 12, 2'b01, 2'b01, 4'b0101, 4'b0100, 200),
                   "channel and bank bits forced");
    test_bijection(reset_map(1'b1), make_tenant(
                   stk_line_addr_t'(34'h0_0000_4000), 12, 2'b01, 2'b01, 4'b0101, 4'b0100, 200),
                   "forced, xor");
    m = random_map(1'b1);
    test_bijection(m, make_tenant(
                   stk_line_addr_t'(34'h0_0001_0000), 14, 2'b10, 2'b10, 4'b1010, 4'b0010, 1000),
                   "random selects, xor");
    test_bijection(random_map(1'b0), make_tenant(
                   stk_line_addr_t'(34'h0_0001_0000), 11, 2'b11, 2'b11, 4'b1111, 4'b1001, 7),
                   "fully confined");
    test_bijection(random_map(1'b1), make_tenant(
                   stk_line_addr_t'(34'h0_0001_0000), 8, 2'b00, 2'b00, 4'b0000, 4'b0000, 3),
                   "unconfined, small");

    $display("amap: window errors");
    test_window_errors();

    $display("amap: xor hashing");
    test_xor();

    $display("amap: two non-conflicting tenants");
    test_two_tenants(1'b0);
    test_two_tenants(1'b1);

    drain();
    check(expected_q.size() == 0, "lookups left without output");
    if (errors == 0 && checked > RANDOM_LOOKUPS) begin
      $display("PASS: test-amap (%0d lookups checked against the reference)", checked);
      $finish;
    end else begin
      $display("FAIL: test-amap (%0d errors, %0d lookups checked)", errors, checked);
      $fatal(1);
    end
  end

  initial begin
    #20ms;
    $display("FAIL: test-amap timed out");
    $fatal(1);
  end

endmodule
