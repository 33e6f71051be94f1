// ============================================================================
// tb_regs_pkg.sv
// APB driver, register table and stk_regs checks
// ============================================================================

package tb_regs_pkg;

  import stk_pkg::*;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

  // One transfer of a burst, with what was sampled in its two phases
  typedef struct {
    bit    write;
    addr_t addr;
    data_t wdata;
    data_t rdata;
    bit    err;
    bit    ready;
    bit    setup_err;
  } apb_transfer_t;

  import "DPI-C" function int stk_header_lookup(
    input string name,
    output int unsigned offset,
    output int unsigned stride,
    output int unsigned reset
  );

  // ==========================================================================
  // APB driver
  // ==========================================================================

  class apb_driver;
    virtual stk_regs_if vif;

    function new(virtual stk_regs_if vif);
      this.vif = vif;
    endfunction

    task automatic idle_bus();
      vif.apb_req.psel    <= 1'b0;
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= 1'b0;
      vif.apb_req.paddr   <= '0;
      vif.apb_req.pwdata  <= '0;
      vif.apb_req.pstrb   <= '0;
    endtask

    // One transfer: setup phase, then an access phase that must complete in
    // its first cycle because the slave has no wait states.
    task automatic transfer(input bit write, input addr_t addr, input data_t wdata,
                            output data_t rdata, output bit err, output bit ready);
      @(posedge vif.clk_i);
      vif.apb_req.psel    <= 1'b1;
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= write;
      vif.apb_req.paddr   <= addr;
      vif.apb_req.pwdata  <= wdata;
      vif.apb_req.pstrb   <= 4'hF;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      @(negedge vif.clk_i);
      rdata = vif.apb_rsp.prdata;
      err   = vif.apb_rsp.pslverr;
      ready = vif.apb_rsp.pready;
      @(posedge vif.clk_i);
      idle_bus();
    endtask

    // A write and a read with no idle cycle between them, so the read's setup
    // phase is the cycle right after the write's access phase.
    task automatic write_read(input addr_t write_addr, input data_t wdata, input addr_t read_addr,
                              output data_t rdata, output bit write_err, output bit read_err);
      @(posedge vif.clk_i);
      vif.apb_req.psel    <= 1'b1;
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= 1'b1;
      vif.apb_req.paddr   <= write_addr;
      vif.apb_req.pwdata  <= wdata;
      vif.apb_req.pstrb   <= 4'hF;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      @(negedge vif.clk_i);
      write_err = vif.apb_rsp.pslverr || !vif.apb_rsp.pready;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= 1'b0;
      vif.apb_req.paddr   <= read_addr;
      vif.apb_req.pwdata  <= '0;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      @(negedge vif.clk_i);
      rdata    = vif.apb_rsp.prdata;
      read_err = vif.apb_rsp.pslverr || !vif.apb_rsp.pready;
      @(posedge vif.clk_i);
      idle_bus();
    endtask

    // Two writes with no idle cycle between them
    task automatic write_pair(input addr_t first_addr, input data_t first_data,
                              input addr_t second_addr, input data_t second_data,
                              output bit first_err, output bit second_err);
      @(posedge vif.clk_i);
      vif.apb_req.psel    <= 1'b1;
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= 1'b1;
      vif.apb_req.paddr   <= first_addr;
      vif.apb_req.pwdata  <= first_data;
      vif.apb_req.pstrb   <= 4'hF;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      @(negedge vif.clk_i);
      first_err = vif.apb_rsp.pslverr || !vif.apb_rsp.pready;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.paddr   <= second_addr;
      vif.apb_req.pwdata  <= second_data;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      @(negedge vif.clk_i);
      second_err = vif.apb_rsp.pslverr || !vif.apb_rsp.pready;
      @(posedge vif.clk_i);
      idle_bus();
    endtask

    // Transfers with no idle cycle between them, so every setup phase follows
    // the previous access phase. PSLVERR is sampled in the setup phases too.
    task automatic burst(inout apb_transfer_t transfers[$]);
      foreach (transfers[i]) begin
        @(posedge vif.clk_i);
        vif.apb_req.psel    <= 1'b1;
        vif.apb_req.penable <= 1'b0;
        vif.apb_req.pwrite  <= transfers[i].write;
        vif.apb_req.paddr   <= transfers[i].addr;
        vif.apb_req.pwdata  <= transfers[i].wdata;
        vif.apb_req.pstrb   <= 4'hF;
        @(negedge vif.clk_i);
        transfers[i].setup_err = vif.apb_rsp.pslverr;
        @(posedge vif.clk_i);
        vif.apb_req.penable <= 1'b1;
        @(negedge vif.clk_i);
        transfers[i].rdata = vif.apb_rsp.prdata;
        transfers[i].err   = vif.apb_rsp.pslverr;
        transfers[i].ready = vif.apb_rsp.pready;
      end
      @(posedge vif.clk_i);
      idle_bus();
    endtask

    task automatic write(input addr_t addr, input data_t wdata, output bit err);
      data_t rdata;
      bit    ready;
      transfer(1'b1, addr, wdata, rdata, err, ready);
      if (!ready) begin
        $display("FAIL: PREADY low in the access phase of a write to 0x%03h", addr);
        err = 1'b1;
      end
    endtask

    task automatic read(input addr_t addr, output data_t rdata, output bit err);
      bit ready;
      transfer(1'b0, addr, '0, rdata, err, ready);
      if (!ready) begin
        $display("FAIL: PREADY low in the access phase of a read of 0x%03h", addr);
        err = 1'b1;
      end
    endtask
  endclass

  // ==========================================================================
  // Register table
  // ==========================================================================

  class reg_entry;
    string       name;
    int unsigned offset;
    int unsigned stride;
    int unsigned count;
    string       access;
    data_t       reset;
    data_t       legal;
    data_t       readback;
    data_t       illegal  [$];

    function addr_t address(int unsigned index);
      return addr_t'(offset + stride * index);
    endfunction
  endclass

  class reg_table;
    reg_entry entries[$];

    static function bit parse_number(string text, output data_t value);
      int code;
      if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
        code = $sscanf(text.substr(2, text.len() - 1), "%h", value);
      end else begin
        code = $sscanf(text, "%d", value);
      end
      return code == 1;
    endfunction

    static function void split(string text, byte separator, ref string parts[$]);
      string item = "";
      parts.delete();
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == separator) begin
          parts.push_back(item);
          item = "";
        end else begin
          item = {item, string'(text[i])};
        end
      end
      parts.push_back(item);
    endfunction

    function bit load(string path);
      int    fd;
      string line;
      string fields[$];
      string words[$];
      int    line_number = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("FAIL: cannot open register table %s", path);
        return 0;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        reg_entry entry;
        data_t    value;
        data_t    number;
        line_number++;
        // Tokenize on blanks
        words.delete();
        begin
          string item = "";
          for (int i = 0; i < line.len(); i++) begin
            if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
              if (item.len() > 0) words.push_back(item);
              item = "";
            end else begin
              item = {item, string'(line[i])};
            end
          end
          if (item.len() > 0) words.push_back(item);
        end
        if (words.size() == 0 || words[0][0] == "#") continue;
        if (words.size() != 9) begin
          $display("FAIL: %s line %0d has %0d fields, expected 9", path, line_number, words.size());
          $fclose(fd);
          return 0;
        end
        entry = new();
        entry.name = words[0];
        entry.access = words[4];
        if (!parse_number(words[1], number)) begin
          $display("FAIL: %s line %0d: bad offset", path, line_number);
          $fclose(fd);
          return 0;
        end
        entry.offset = number;
        if (!parse_number(words[2], number) || !parse_number(words[3], value)) begin
          $display("FAIL: %s line %0d: bad stride or count", path, line_number);
          $fclose(fd);
          return 0;
        end
        entry.stride = number;
        entry.count  = value;
        if (!parse_number(
                words[5], entry.reset
            ) || !parse_number(
                words[6], entry.legal
            ) || !parse_number(
                words[7], entry.readback
            )) begin
          $display("FAIL: %s line %0d: bad value", path, line_number);
          $fclose(fd);
          return 0;
        end
        if (words[8] != "-") begin
          split(words[8], ",", fields);
          foreach (fields[i]) begin
            if (!parse_number(fields[i], value)) begin
              $display("FAIL: %s line %0d: bad illegal value", path, line_number);
              $fclose(fd);
              return 0;
            end
            entry.illegal.push_back(value);
          end
        end
        if (!(entry.access inside {"RO", "RW", "W1C", "WO", "SH", "STATIC", "MAP"})) begin
          $display("FAIL: %s line %0d: unknown access type %s", path, line_number, entry.access);
          $fclose(fd);
          return 0;
        end
        entries.push_back(entry);
      end
      $fclose(fd);
      if (entries.size() == 0) begin
        $display("FAIL: register table %s is empty", path);
        return 0;
      end
      return 1;
    endfunction

    function bit mapped(addr_t addr);
      foreach (entries[i]) begin
        for (int unsigned k = 0; k < entries[i].count; k++) begin
          if (entries[i].address(k) == addr) return 1;
        end
      end
      return 0;
    endfunction

    function reg_entry find(string name);
      foreach (entries[i]) begin
        if (entries[i].name == name) return entries[i];
      end
      return null;
    endfunction
  endclass

  // ==========================================================================
  // Map conflict reference
  // ==========================================================================

  typedef struct {
    bit          enable;
    int unsigned win_log2;
    int unsigned channel_mask;
    int unsigned channel_value;
    int unsigned bank_mask;
    int unsigned bank_value;
    int unsigned row_base;
  } tenant_t;

  class conflict_model;
    // Counts, position by position, the window offset bits that land in the
    // row offset.
    static function int unsigned rows(tenant_t t, int unsigned selects[10]);
      int count = 0;
      for (int p = 0; p < int'(t.win_log2); p++) begin
        bit consumed = 0;
        for (int k = 0; k < 4; k++) if (selects[k] == p) consumed = 1;
        for (int k = 0; k < 2; k++) if (!t.channel_mask[k] && selects[4+k] == p) consumed = 1;
        for (int k = 0; k < 2; k++) if (!t.bank_mask[2+k] && selects[6+k] == p) consumed = 1;
        for (int k = 0; k < 2; k++) if (!t.bank_mask[k] && selects[8+k] == p) consumed = 1;
        if (!consumed) count++;
      end
      return 1 << count;
    endfunction

    static function bit uses_cell(tenant_t t, int unsigned channel, int unsigned bank);
      return ((channel & t.channel_mask) == (t.channel_value & t.channel_mask)) &&
          ((bank & t.bank_mask) == (t.bank_value & t.bank_mask));
    endfunction

    static function bit conflict(int unsigned selects[10], tenant_t tenants[NUM_TENANTS]);
      for (int i = 0; i < 10; i++) begin
        for (int j = i + 1; j < 10; j++) begin
          if (selects[i] == selects[j]) return 1;
        end
      end
      foreach (tenants[t]) begin
        if (tenants[t].enable && tenants[t].row_base + rows(tenants[t], selects) > 32768) return 1;
      end
      for (int a = 0; a < NUM_TENANTS; a++) begin
        for (int b = a + 1; b < NUM_TENANTS; b++) begin
          bit share = 0;
          if (!tenants[a].enable || !tenants[b].enable) continue;
          for (int unsigned channel = 0; channel < 4; channel++) begin
            for (int unsigned bank = 0; bank < 16; bank++) begin
              if (uses_cell(tenants[a], channel, bank) && uses_cell(tenants[b], channel, bank))
                share = 1;
            end
          end
          if (share && tenants[a].row_base < tenants[b].row_base + rows(
                  tenants[b], selects
              ) && tenants[b].row_base < tenants[a].row_base + rows(
                  tenants[a], selects
              ))
            return 1;
        end
      end
      return 0;
    endfunction
  endclass

  // ==========================================================================
  // Tenant counter reference
  // ==========================================================================
  // Follows the register description cycle by cycle: a CNT_CTRL write copies
  // the live counts as they stand before the events of its own cycle, CLEAR
  // zeroes them, and then the events of that cycle are added. A sample is
  // binned with the edges in force before a HIST_EDGE write of its cycle.

  localparam int unsigned HIST_BINS = 16;
  localparam longint unsigned LINES_MAX = 64'hFFFF_FFFF_FFFF;

  class counter_model;
    longint unsigned rd_live             [  NUM_TENANTS];
    longint unsigned wr_live             [  NUM_TENANTS];
    longint unsigned rd_snap             [  NUM_TENANTS];
    longint unsigned wr_snap             [  NUM_TENANTS];
    longint unsigned hist_live           [  NUM_TENANTS] [HIST_BINS];
    longint unsigned hist_snap           [  NUM_TENANTS] [HIST_BINS];
    int unsigned     edges               [HIST_BINS - 1];
    longint unsigned samples_since_clear;
    longint unsigned samples_total;
    longint unsigned events_total;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (rd_live[t]) begin
        rd_live[t] = 0;
        wr_live[t] = 0;
        rd_snap[t] = 0;
        wr_snap[t] = 0;
        foreach (hist_live[t][b]) begin
          hist_live[t][b] = 0;
          hist_snap[t][b] = 0;
        end
      end
      foreach (edges[i]) edges[i] = 24 + 8 * i;
      samples_since_clear = 0;
    endfunction

    function int unsigned bin_of(int unsigned cycles);
      foreach (edges[i]) if (cycles <= edges[i]) return i;
      return HIST_BINS - 1;
    endfunction

    static function longint unsigned add_sat(longint unsigned value, int unsigned inc,
                                             longint unsigned limit);
      return (value + inc > limit) ? limit : value + inc;
    endfunction

    // One clock edge as seen at the register block's inputs
    function void step(bit snapshot, bit clear, stk_bw_evt_t bw[], stk_lat_sample_t lat[],
                       int edge_index, int unsigned edge_value);
      if (snapshot) begin
        rd_snap   = rd_live;
        wr_snap   = wr_live;
        hist_snap = hist_live;
        if (clear) begin
          foreach (rd_live[t]) begin
            rd_live[t] = 0;
            wr_live[t] = 0;
            foreach (hist_live[t][b]) hist_live[t][b] = 0;
          end
          samples_since_clear = 0;
        end
      end
      foreach (bw[c]) begin
        if (!bw[c].valid) continue;
        events_total++;
        if (bw[c].write) wr_live[bw[c].tenant] = add_sat(wr_live[bw[c].tenant], 1, LINES_MAX);
        else rd_live[bw[c].tenant] = add_sat(rd_live[bw[c].tenant], 1, LINES_MAX);
      end
      foreach (lat[p]) begin
        int unsigned b;
        if (!lat[p].valid) continue;
        b = bin_of(lat[p].cycles);
        hist_live[lat[p].tenant][b] = add_sat(hist_live[lat[p].tenant][b], 1, 64'hFFFF_FFFF);
        samples_since_clear++;
        samples_total++;
      end
      if (edge_index >= 0) edges[edge_index] = edge_value;
    endfunction
  endclass

  // ==========================================================================
  // Register test
  // ==========================================================================

  class regs_test;
    virtual stk_regs_if vif;
    apb_driver          apb;
    reg_table           table_;
    data_t              expected[addr_t];
    int unsigned        checks;
    int unsigned        errors;

    localparam addr_t STATUS = 16'h010;
    localparam data_t STATUS_IDLE = 32'h0000_2000;
    localparam addr_t IRQ_STATUS = 16'h014;
    localparam addr_t IRQ_ENABLE = 16'h018;
    localparam addr_t PHY_ERROR = 16'h01C;
    localparam addr_t COMMIT = 16'h00C;
    localparam addr_t CTRL = 16'h008;
    localparam addr_t CNT_CTRL = 16'hA80;
    localparam addr_t HIST_EDGE = 16'hA84;
    localparam addr_t HIST = 16'hB00;
    localparam addr_t LINES = 16'hA00;

    counter_model counters;
    bit           traffic_on;

    apb_transfer_t   burst_q     [$];
    stk_elog_entry_t log_entries [$];
    bit              log_model_on;
    int unsigned     log_pops;

    function new(virtual stk_regs_if vif);
      this.vif = vif;
      apb      = new(vif);
      table_   = new();
      counters = new();
    endfunction

    // ---- Checking helpers ---------------------------------------------------

    function void check(bit condition, string message);
      checks++;
      if (!condition) begin
        errors++;
        $display("FAIL: %s", message);
      end
    endfunction

    task automatic cycles(int unsigned count);
      repeat (count) @(posedge vif.clk_i);
    endtask

    task automatic write_ok(addr_t addr, data_t value);
      bit err;
      apb.write(addr, value, err);
      check(!err, $sformatf("write of 0x%08h to 0x%03h refused", value, addr));
    endtask

    task automatic write_err(addr_t addr, data_t value);
      bit err;
      apb.write(addr, value, err);
      check(err, $sformatf("write of 0x%08h to 0x%03h accepted, PSLVERR expected", value, addr));
    endtask

    task automatic read_expect(addr_t addr, data_t value, string what = "");
      data_t data;
      bit    err;
      apb.read(addr, data, err);
      check(!err, $sformatf("read of 0x%03h %s gave PSLVERR", addr, what));
      check(data == value, $sformatf(
            "read of 0x%03h %s: 0x%08h, expected 0x%08h", addr, what, data, value));
    endtask

    task automatic write_read_expect(addr_t write_addr, data_t wdata, addr_t read_addr,
                                     data_t value, string what);
      data_t data;
      bit    write_err;
      bit    read_err;
      apb.write_read(write_addr, wdata, read_addr, data, write_err, read_err);
      check(!write_err && !read_err, $sformatf("back-to-back write and read %s refused", what));
      check(data == value, $sformatf(
            "read of 0x%03h right after a write %s: 0x%08h, expected 0x%08h",
            read_addr,
            what,
            data,
            value
            ));
    endtask

    // ---- Bursts ---------------------------------------------------------------

    function void queue_transfer(bit write, addr_t addr, data_t wdata = '0);
      apb_transfer_t transfer;
      transfer.write     = write;
      transfer.addr      = addr;
      transfer.wdata     = wdata;
      transfer.rdata     = '0;
      transfer.err       = 0;
      transfer.ready     = 0;
      transfer.setup_err = 0;
      burst_q.push_back(transfer);
    endfunction

    task automatic run_burst(string what);
      apb.burst(burst_q);
      foreach (burst_q[i]) begin
        check(burst_q[i].ready && !burst_q[i].setup_err, $sformatf(
              "%s, transfer %0d (0x%03h): PREADY %0d, PSLVERR %0d in the setup phase",
              what,
              i,
              burst_q[i].addr,
              burst_q[i].ready,
              burst_q[i].setup_err
              ));
      end
    endtask

    function void expect_burst_read(int index, data_t value, string what);
      check(!burst_q[index].write && !burst_q[index].err, $sformatf(
            "%s: read %0d of 0x%03h gave PSLVERR", what, index, burst_q[index].addr));
      check(burst_q[index].rdata == value, $sformatf(
            "%s: read %0d of 0x%03h gave 0x%08h, expected 0x%08h",
            what,
            index,
            burst_q[index].addr,
            burst_q[index].rdata,
            value
            ));
    endfunction

    function void expect_burst_error(int index, bit refused, string what);
      check(burst_q[index].err == refused, $sformatf(
            "%s: transfer %0d to 0x%03h gave PSLVERR %0d, expected %0d",
            what,
            index,
            burst_q[index].addr,
            burst_q[index].err,
            refused
            ));
    endfunction

    task automatic read_value(addr_t addr, output data_t data);
      bit err;
      apb.read(addr, data, err);
      check(!err, $sformatf("read of 0x%03h gave PSLVERR", addr));
    endtask

    task automatic read_all(string what, bit skip_status);
      foreach (table_.entries[i]) begin
        for (int unsigned k = 0; k < table_.entries[i].count; k++) begin
          addr_t addr = table_.entries[i].address(k);
          if (skip_status && addr == STATUS) continue;
          read_expect(addr, expected[addr], $sformatf(
                      "(%s[%0d], %s)", table_.entries[i].name, k, what));
        end
      end
    endtask

    // The table gives the top-level STATUS, with IDLE set. This testbench
    // holds idle low through reset, so the unit reads it clear.
    function void reset_expected();
      foreach (table_.entries[i]) begin
        for (int unsigned k = 0; k < table_.entries[i].count; k++) begin
          expected[table_.entries[i].address(k)] = table_.entries[i].reset;
        end
      end
      expected[STATUS] &= ~STATUS_IDLE;
    endfunction

    task automatic drive_inputs_low();
      vif.timing_pending <= '0;
      vif.init_busy      <= 1'b0;
      vif.init_done      <= 1'b0;
      vif.init_fail      <= 1'b0;
      vif.idle           <= 1'b0;
      vif.erasure_busy   <= '0;
      vif.erasure_full   <= '0;
      vif.phy_missing    <= '0;
      vif.phy_spurious   <= '0;
      for (int c = 0; c < vif.NUM_CH; c++) vif.ecc_evt[c] <= '0;
      for (int c = 0; c < vif.NUM_CH; c++) vif.power_state[c] <= POWER_ACTIVE;
      vif.ref_overrun     <= '0;
      vif.scrub_pass      <= '0;
      vif.elog_head       <= '0;
      vif.elog_count      <= '0;
      vif.elog_drops      <= '0;
      vif.elog_overflow   <= 1'b0;
      vif.record_complete <= '0;
      vif.record_overflow <= '0;
      for (int c = 0; c < vif.NUM_CH; c++) vif.bw_evt[c] <= '0;
      for (int p = 0; p < vif.NUM_PORTS; p++) vif.lat_sample[p] <= '0;
    endtask

    task automatic reset_dut();
      apb.idle_bus();
      drive_inputs_low();
      vif.rst_ni <= 1'b0;
      cycles(5);
      check(!vif.apb_rsp.pready, "PREADY high during reset");
      @(negedge vif.clk_i);
      vif.rst_ni <= 1'b1;
      reset_expected();
    endtask

    // ---- Table against the C header ----------------------------------------

    task automatic test_header();
      foreach (table_.entries[i]) begin
        int unsigned offset;
        int unsigned stride;
        int unsigned reset;
        reg_entry entry = table_.entries[i];
        string name = (entry.name == "CONFIG" && vif.NUM_PORTS != 4) ? "CONFIG_NAT" : entry.name;
        int found = stk_header_lookup(name, offset, stride, reset);
        check(found == 1, $sformatf("header has no %s", entry.name));
        if (found == 1) begin
          check(offset == entry.offset && stride == entry.stride && reset == entry.reset, $sformatf(
                "header %s: offset 0x%03h stride 0x%0h reset 0x%08h",
                entry.name,
                offset,
                stride,
                reset
                ));
        end
      end
    endtask

    // ---- Reset values and access types -------------------------------------

    task automatic test_reset_values();
      read_all("after reset", 0);
    endtask

    task automatic test_access_types();
      vif.idle <= 1'b1;
      foreach (table_.entries[i]) begin
        reg_entry entry = table_.entries[i];
        for (int unsigned k = 0; k < entry.count; k++) begin
          addr_t addr = entry.address(k);
          string what = $sformatf("%s[%0d]", entry.name, k);
          if (entry.access == "RO") begin
            write_err(addr, entry.legal);
            if (addr != STATUS) read_expect(addr, expected[addr], {what, " after RO write"});
            continue;
          end
          write_ok(addr, entry.legal);
          read_expect(addr, entry.readback, {what, " after legal write"});
          expected[addr] = entry.readback;
          foreach (entry.illegal[n]) begin
            write_err(addr, entry.illegal[n]);
            read_expect(addr, expected[addr], {what, " after illegal write"});
          end
          write_ok(addr, entry.reset);
          expected[addr] = entry.reset;
          read_expect(addr, expected[addr], {what, " after restore"});
        end
      end
      vif.idle <= 1'b0;
    endtask

    task automatic test_static_and_map_locks();
      // STATIC registers refuse writes while init is busy or done
      for (int phase = 0; phase < 2; phase++) begin
        vif.init_busy <= (phase == 0);
        vif.init_done <= (phase == 1);
        foreach (table_.entries[i]) begin
          reg_entry entry = table_.entries[i];
          if (entry.access != "STATIC") continue;
          for (int unsigned k = 0; k < entry.count; k++) begin
            addr_t addr = entry.address(k);
            write_err(addr, entry.legal);
            read_expect(addr, expected[addr], $sformatf("%s[%0d] after locked write", entry.name, k
                        ));
          end
        end
      end
      vif.init_busy <= 1'b0;
      vif.init_done <= 1'b0;

      // MAP registers refuse writes while a request is outstanding
      vif.idle <= 1'b0;
      foreach (table_.entries[i]) begin
        reg_entry entry = table_.entries[i];
        if (entry.access != "MAP") continue;
        for (int unsigned k = 0; k < entry.count; k++) begin
          addr_t addr = entry.address(k);
          write_err(addr, entry.legal);
          read_expect(addr, expected[addr], $sformatf("%s[%0d] after busy write", entry.name, k));
        end
      end

      // Other registers are writable in both states
      vif.init_busy <= 1'b1;
      write_ok(16'h110, 32'd70);
      read_expect(16'h110, 32'd70, "T_RC while init busy");
      write_ok(16'h110, 32'd65);
      write_ok(16'h188, 32'd16);

      // A timing commit is refused during init, other commits are not
      write_err(16'h00C, 32'h1);
      write_ok(16'h00C, 32'h2);
      vif.init_busy <= 1'b0;
    endtask

    task automatic test_unmapped();
      addr_t extra[$] = '{16'h1000, 16'h1004, 16'h2100, 16'h4000, 16'h8800, 16'hF00C, 16'hFFFC};
      for (int unsigned offset = 0; offset < 16'h1000; offset += 4) begin
        data_t data;
        bit    err;
        if (table_.mapped(addr_t'(offset))) continue;
        apb.read(addr_t'(offset), data, err);
        check(err && data == '0, $sformatf(
              "unmapped read of 0x%03h: PSLVERR %0d data 0x%08h", offset, err, data));
        write_err(addr_t'(offset), 32'hFFFF_FFFF);
      end
      foreach (table_.entries[i]) begin
        for (int unsigned low = 1; low < 4; low++) begin
          extra.push_back(table_.entries[i].address(0) + addr_t'(low));
        end
      end
      foreach (extra[i]) begin
        data_t data;
        bit    err;
        apb.read(extra[i], data, err);
        check(err && data == '0, $sformatf(
              "unmapped read of 0x%04h: PSLVERR %0d data 0x%08h", extra[i], err, data));
        write_err(extra[i], 32'hFFFF_FFFF);
      end
      read_all("after unmapped accesses", 0);
    endtask

    // ---- Window alignment ---------------------------------------------------

    task automatic test_window_alignment();
      addr_t base = 16'h460;  // tenant 3
      vif.idle <= 1'b1;
      write_ok(base + 8, 32'd10);
      write_err(base + 0, 32'h0000_8000);
      read_expect(base + 0, 32'h0, "WIN_BASE_LO after misaligned write");
      write_ok(base + 0, 32'h0003_003F);
      read_expect(base + 0, 32'h0003_0000, "WIN_BASE_LO after aligned write");
      write_err(base + 8, 32'd11);
      write_err(base + 8, 32'd12);
      read_expect(base + 8, 32'd10, "WIN_SIZE after misaligned size");
      write_ok(base + 8, 32'd9);
      write_ok(base + 4, 32'hFF);
      read_expect(base + 4, 32'hFF, "WIN_BASE_HI");
      write_ok(base + 4, 32'h0);
      write_ok(base + 8, 32'd0);
      write_ok(base + 0, 32'h0);
      vif.idle <= 1'b0;
    endtask

    // ---- Outputs ------------------------------------------------------------

    task automatic test_outputs();
      stk_tenant_cfg_t tenant;
      vif.idle <= 1'b1;
      write_ok(16'h4A8, 32'd12);
      write_ok(16'h4A0, 32'h1234_0000);
      write_ok(16'h4A4, 32'h56);
      write_ok(16'h4AC, 32'h5A21);
      write_ok(16'h4B0, 32'h1234);
      write_ok(16'h4B4, 32'h1);
      write_ok(16'h300, 32'hFEDC);
      write_ok(16'h304, 32'hBA);
      write_ok(16'h308, 32'h98);
      write_ok(16'h30C, 32'h76);
      write_ok(16'h310, 32'h1);
      write_ok(16'h608, 32'h105);
      write_ok(16'h180, 32'h0A05);
      write_ok(16'h184, 32'h341);
      write_ok(16'h188, 32'h40);
      write_ok(16'h200, 32'd7);
      write_ok(16'h204, 32'hDEAD_BEEF);
      write_ok(16'h2A4, 32'h1122_3344);
      @(negedge vif.clk_i);
      tenant = vif.tenant_cfg[5];
      check(
          tenant.win_base == {8'h56, 26'h048_D000} && tenant.win_log2 == 12 &&
                tenant.channel_mask == 2'd1 && tenant.channel_value == 2'd2 &&
                tenant.bank_mask == 4'hA && tenant.bank_value == 4'h5 &&
                tenant.row_base == 15'h1234 && tenant.enable,
          $sformatf("tenant_cfg_o[5] = %p", tenant));
      check(
          vif.map_cfg.col_sel == 16'hFEDC && vif.map_cfg.channel_sel == 8'hBA &&
                vif.map_cfg.bank_group_sel == 8'h98 && vif.map_cfg.bank_sel == 8'h76 &&
                vif.map_cfg.xor_en,
          $sformatf("map_cfg_o = %p", vif.map_cfg));
      check(vif.port_cfg[2].tenant_id == 3'd5 && vif.port_cfg[2].tenant_src == TENANT_FROM_USER,
            "port_cfg_o[2]");
      check(vif.port_cfg[1] == '0 && vif.port_cfg[3] == '0, "port_cfg_o of other ports");
      check(
          vif.chan_ctrl.rl == 5'd5 && vif.chan_ctrl.wl == 5'd10 &&
                vif.chan_ctrl.ref_mode == REF_PER_BANK && vif.chan_ctrl.ref_postpone_max == 4 &&
                vif.chan_ctrl.ref_pullin_max == 3 && vif.chan_ctrl.idle_close == 8'h40,
          $sformatf("chan_ctrl_o = %p", vif.chan_ctrl));
      check(vif.init_len == 6'd7 && vif.train_timeout == 32'hDEAD_BEEF, "init_len_o, timeout");
      check(
          vif.init_table[9].mr_addr == 8'h11 && vif.init_table[9].mr_data == 8'h22 &&
                vif.init_table[9].wait_cycles == 16'h3344 && vif.init_table[8] == '0,
          "init_table_o[9]");

      // Restore
      write_ok(16'h4B4, 32'h0);
      write_ok(16'h4B0, 32'h0);
      write_ok(16'h4AC, 32'h0);
      write_ok(16'h4A8, 32'h0);
      write_ok(16'h4A4, 32'h0);
      write_ok(16'h4A0, 32'h0);
      write_ok(16'h300, 32'h3210);
      write_ok(16'h304, 32'h54);
      write_ok(16'h308, 32'h76);
      write_ok(16'h30C, 32'h98);
      write_ok(16'h310, 32'h0);
      write_ok(16'h608, 32'h0);
      write_ok(16'h180, 32'h0608);
      write_ok(16'h184, 32'h880);
      write_ok(16'h188, 32'd16);
      write_ok(16'h200, 32'd0);
      write_ok(16'h204, 32'h0);
      write_ok(16'h2A4, 32'h0);
      vif.idle <= 1'b0;
      read_all("after output test", 0);
    endtask

    // ---- Timing shadow and commit -------------------------------------------

    task automatic test_timing_commit();
      int unsigned pulses;
      data_t       status;
      write_ok(16'h110, 32'd99);
      write_ok(16'h148, 32'd4000);
      read_expect(16'h110, 32'd99, "T_RC shadow");
      check(vif.timing_shadow.t_rc == 8'd65 && vif.timing_shadow.t_refi == 16'd5616,
            "timing output changed before the commit");
      check(!vif.timing_commit, "commit pulse without COMMIT");

      write_ok(COMMIT, 32'h1);
      pulses = 0;
      for (int i = 0; i < 6; i++) begin
        @(negedge vif.clk_i);
        if (vif.timing_commit) begin
          pulses++;
          check(vif.timing_shadow.t_rc == 8'd99 && vif.timing_shadow.t_refi == 16'd4000,
                "timing output during the commit pulse");
        end
      end
      check(pulses == 1, $sformatf("%0d commit pulses, expected 1", pulses));

      // Later shadow writes wait for the next commit
      write_ok(16'h110, 32'd70);
      check(vif.timing_shadow.t_rc == 8'd99, "shadow write reached the channels uncommitted");

      vif.timing_pending <= 4'b0100;
      cycles(1);
      read_value(STATUS, status);
      check(status[3], "TIMING_PENDING clear while a channel is pending");
      vif.timing_pending <= 4'b0000;
      cycles(1);
      read_value(STATUS, status);
      check(!status[3], "TIMING_PENDING set after every channel applied");

      write_ok(16'h110, 32'd65);
      write_ok(16'h148, 32'd5616);
      write_ok(COMMIT, 32'h1);
      cycles(2);
      check(vif.timing_shadow == stk_pkg::STK_TIMING_REF, "timing output after restore");
    endtask

    // ---- Refresh rule ---------------------------------------------------------
    // The rule of the interface specification, section 8.3, in DRAM clocks

    localparam addr_t T_RP = 16'h108;
    localparam addr_t T_RAS = 16'h10C;
    localparam addr_t T_RD2PRE = 16'h134;
    localparam addr_t T_WR2PRE = 16'h138;
    localparam addr_t T_RREFD = 16'h13C;
    localparam addr_t T_RFC_AB = 16'h140;
    localparam addr_t T_RFC_PB = 16'h144;
    localparam addr_t T_REFI = 16'h148;
    localparam addr_t T_XP = 16'h14C;
    localparam addr_t T_CKE = 16'h150;
    localparam addr_t T_XS = 16'h154;
    localparam addr_t T_MOD = 16'h15C;
    localparam addr_t REFRESH = 16'h184;
    localparam data_t REFRESH_RESET = 32'h880;

    static function int unsigned max2(int unsigned a, int unsigned b);
      return (a > b) ? a : b;
    endfunction

    // Smallest T_REFI that meets both conditions of the rule
    static function int unsigned refresh_need(stk_timing_t timing, bit per_bank);
      int unsigned close;
      int unsigned exit_down;
      int unsigned restart;
      int unsigned interval;
      int unsigned twice;
      close     = int'(timing.t_ras) + int'(timing.t_rd2pre) + int'(timing.t_wr2pre) +
          int'(timing.t_rp);
      exit_down = int'(timing.t_cke) + int'(timing.t_xp);
      restart   = max2(max2(max2(timing.t_rfc_ab, timing.t_rfc_pb), max2(timing.t_rrefd,
                                                                          timing.t_xs)),
                       max2(timing.t_xp, timing.t_mod));
      if (per_bank) begin
        interval = 16 * (max2(max2(close + int'(timing.t_rrefd), int'(timing.t_rfc_pb) + 8),
                              exit_down) + 16);
        twice    = 16 * (restart + close + 16);
      end else begin
        interval = max2(close, exit_down) + int'(timing.t_rfc_ab) + 16;
        twice    = restart + close + 16;
      end
      return max2(interval, (twice + 1) / 2);
    endfunction

    stk_timing_t rule_active;
    stk_timing_t rule_shadow;
    bit          rule_per_bank;
    int unsigned rule_accepted      [2];
    int unsigned rule_refused       [2];
    int unsigned rule_edges         [2];
    int unsigned rule_mode_switches;
    int unsigned rule_mode_refusals;

    // Writes the terms of the rule into the shadow, T_REFI last
    task automatic rule_write_set(stk_timing_t timing);
      write_ok(T_RP, data_t'(timing.t_rp));
      write_ok(T_RAS, data_t'(timing.t_ras));
      write_ok(T_RD2PRE, data_t'(timing.t_rd2pre));
      write_ok(T_WR2PRE, data_t'(timing.t_wr2pre));
      write_ok(T_RREFD, data_t'(timing.t_rrefd));
      write_ok(T_RFC_AB, data_t'(timing.t_rfc_ab));
      write_ok(T_RFC_PB, data_t'(timing.t_rfc_pb));
      write_ok(T_XP, data_t'(timing.t_xp));
      write_ok(T_CKE, data_t'(timing.t_cke));
      write_ok(T_XS, data_t'(timing.t_xs));
      write_ok(T_MOD, data_t'(timing.t_mod));
      write_ok(T_REFI, data_t'(timing.t_refi));
      rule_shadow = timing;
    endtask

    // COMMIT.TIMING of the shadow, accepted exactly when the rule holds. A
    // refused commit leaves the active set and the QoS set unchanged.
    task automatic rule_commit(string what, bit back_to_back = 0, bit with_qos = 0);
      bit          err;
      bit          refi_err;
      bit          accept;
      int unsigned need;
      need   = refresh_need(rule_shadow, rule_per_bank);
      accept = int'(rule_shadow.t_refi) >= need;
      if (back_to_back) begin
        apb.write_pair(T_REFI, data_t'(rule_shadow.t_refi), COMMIT, with_qos ? 32'h3 : 32'h1,
                       refi_err, err);
        check(!refi_err, $sformatf("%s: T_REFI write refused", what));
      end else begin
        apb.write(COMMIT, with_qos ? 32'h3 : 32'h1, err);
      end
      check(err == !accept, $sformatf(
            "%s: %s-bank commit of T_REFI %0d against %0d %s",
            what,
            rule_per_bank ? "per" : "all",
            rule_shadow.t_refi,
            need,
            err ? "refused" : "accepted"
            ));
      if (int'(rule_shadow.t_refi) == need || int'(rule_shadow.t_refi) + 1 == need) begin
        rule_edges[rule_per_bank]++;
      end
      if (accept) begin
        rule_accepted[rule_per_bank]++;
        rule_active = rule_shadow;
      end else begin
        rule_refused[rule_per_bank]++;
      end
      cycles(2);
      check(vif.timing_shadow == rule_active, $sformatf("%s: active timing set", what));
    endtask

    // A REFRESH.MODE write, judged against the active set
    task automatic rule_mode(bit per_bank, string what);
      bit          err;
      bit          accept;
      int unsigned need;
      need   = refresh_need(rule_active, per_bank);
      accept = int'(rule_active.t_refi) >= need;
      apb.write(REFRESH, REFRESH_RESET | data_t'(per_bank), err);
      check(err == !accept, $sformatf(
            "%s: REFRESH.MODE %0d with active T_REFI %0d against %0d %s",
            what,
            per_bank,
            rule_active.t_refi,
            need,
            err ? "refused" : "accepted"
            ));
      if (accept) rule_per_bank = per_bank;
      read_expect(REFRESH, REFRESH_RESET | data_t'(rule_per_bank), {what, ", REFRESH"});
      check(vif.chan_ctrl.ref_mode == stk_ref_mode_e'(rule_per_bank), {what, ", mode output"});
    endtask

    task automatic test_refresh_rule();
      stk_timing_t timing;
      data_t       starve;
      rule_active   = stk_pkg::STK_TIMING_REF;
      rule_shadow   = rule_active;
      rule_per_bank = 0;
      rule_accepted = '{0, 0};
      rule_refused  = '{0, 0};
      rule_edges    = '{0, 0};
      rule_mode_switches = 0;
      rule_mode_refusals = 0;
      check(refresh_need(rule_active, 0) == 623 && refresh_need(rule_active, 1) == 5104,
            "needs of the reference set differ from the figures of the specification");

      // All-bank edge of the interval condition, with the pair of writes back
      // to back
      timing = rule_active;
      timing.t_refi = 16'd623;
      rule_write_set(timing);
      rule_commit("all-bank at the rule", 1);
      rule_shadow.t_refi = 16'd622;
      rule_commit("all-bank one below the rule", 1);
      timing = rule_active;
      timing.t_rfc_ab = 12'd505;
      rule_write_set(timing);
      rule_commit("all-bank, T_RFC_AB one above the rule");

      // All-bank, power-down exit longer than the close time (920)
      timing = rule_active;
      timing.t_cke = 8'd200;
      timing.t_xp = 8'd200;
      timing.t_refi = 16'd920;
      rule_write_set(timing);
      rule_commit("all-bank at the rule of T_CKE + T_XP", 1);
      rule_shadow.t_refi = 16'd919;
      rule_commit("all-bank one below the rule of T_CKE + T_XP", 1);

      // All-bank restart condition, S = T_XS. An odd S + C + 16 (4,213) checks
      // that the interval is rounded up.
      timing = rule_active;
      timing.t_xs = 12'd4094;
      timing.t_refi = 16'd2107;
      rule_write_set(timing);
      rule_commit("all-bank at the restart rule", 1);
      rule_shadow.t_refi = 16'd2106;
      rule_commit("all-bank one below the restart rule", 1);
      timing.t_xs = 12'd4095;
      timing.t_refi = 16'd2107;
      rule_write_set(timing);
      rule_commit("all-bank at the restart rule with T_XS 4095", 1);
      rule_shadow.t_refi = 16'd2106;
      rule_commit("all-bank one below the restart rule with T_XS 4095", 1);

      // All-bank restart condition, S = T_MOD (187)
      timing = stk_pkg::STK_TIMING_REF;
      timing.t_rfc_ab = 12'd50;
      timing.t_rfc_pb = 12'd50;
      timing.t_xs = 12'd50;
      timing.t_mod = 8'd255;
      timing.t_refi = 16'd187;
      rule_write_set(timing);
      rule_commit("all-bank at the restart rule of T_MOD", 1);
      rule_shadow.t_refi = 16'd186;
      rule_commit("all-bank one below the restart rule of T_MOD", 1);

      // A mode write is judged on the active set, not the shadow
      timing = rule_active;
      timing.t_refi = 16'd5616;
      rule_write_set(timing);
      rule_mode(1, "per-bank mode over an active T_REFI of 187");
      timing.t_refi = 16'd5104;
      rule_write_set(timing);
      rule_commit("all-bank commit of the per-bank edge", 1);
      rule_mode(1, "per-bank mode over an active T_REFI of 5104");

      // Per-bank restart condition of the reference set (5,104)
      timing = stk_pkg::STK_TIMING_REF;
      timing.t_refi = 16'd5104;
      rule_write_set(timing);
      rule_commit("per-bank at the restart rule", 1);
      rule_shadow.t_refi = 16'd5103;
      rule_commit("per-bank one below the restart rule", 1);

      // Per-bank interval condition, T_RFC_PB and the copy window charged in
      // every REFPB (16 x (500 + 8 + 16) = 8,384)
      timing = rule_active;
      timing.t_rfc_pb = 12'd500;
      timing.t_refi = 16'd8384;
      rule_write_set(timing);
      rule_commit("per-bank at the rule of T_RFC_PB", 1);
      rule_shadow.t_refi = 16'd8383;
      rule_commit("per-bank one below the rule of T_RFC_PB", 1);
      rule_shadow.t_refi = 16'd8256;
      rule_commit("per-bank, T_RFC_PB 500 without the copy window", 1);
      rule_shadow.t_refi = 16'd2600;
      rule_commit("per-bank, T_RFC_PB 500 under the old rule", 1);

      // A set whose credit can land in every copy window of a drain (T_RFC_PB
      // 232, 16 x (232 + 16) = 3,968) is refused, and 4,096 is accepted
      timing = stk_pkg::STK_TIMING_REF;
      timing.t_rfc_ab = 12'd232;
      timing.t_rfc_pb = 12'd232;
      timing.t_xs = 12'd232;
      timing.t_refi = 16'd3968;
      rule_write_set(timing);
      rule_commit("per-bank drain set without the copy window", 1);
      rule_shadow.t_refi = 16'd4095;
      rule_commit("per-bank drain set one below the rule", 1);
      rule_shadow.t_refi = 16'd4096;
      rule_commit("per-bank drain set at the rule", 1);

      // Per-bank interval condition, close and T_RREFD (2,096), with a short
      // restart
      timing = rule_active;
      timing.t_rfc_ab = 12'd50;
      timing.t_rfc_pb = 12'd100;
      timing.t_xs = 12'd50;
      timing.t_refi = 16'd2096;
      rule_write_set(timing);
      rule_commit("per-bank at the rule", 1);
      rule_shadow.t_refi = 16'd2095;
      rule_commit("per-bank one below the rule", 1);
      timing = rule_active;
      timing.t_rrefd = 8'd13;
      rule_write_set(timing);
      rule_commit("per-bank, T_RREFD one above the rule");
      rule_shadow.t_refi = 16'd2112;
      rule_commit("per-bank at the rule with T_RREFD 13", 1);

      // Per-bank interval condition, power-down exit (8,416)
      timing = rule_active;
      timing.t_cke = 8'd255;
      timing.t_xp = 8'd255;
      timing.t_refi = 16'd8416;
      rule_write_set(timing);
      rule_commit("per-bank at the rule of T_CKE + T_XP", 1);
      rule_shadow.t_refi = 16'd8415;
      rule_commit("per-bank one below the rule of T_CKE + T_XP", 1);

      // Per-bank restart condition, S = T_RFC_AB (16,952)
      timing = rule_active;
      timing.t_cke = 8'd8;
      timing.t_xp = 8'd11;
      timing.t_rfc_ab = 12'd2000;
      timing.t_refi = 16'd16952;
      rule_write_set(timing);
      rule_commit("per-bank at the restart rule of T_RFC_AB", 1);
      rule_shadow.t_refi = 16'd16951;
      rule_commit("per-bank one below the restart rule of T_RFC_AB", 1);
      timing.t_rfc_ab = 12'd50;
      timing.t_refi = 16'd2112;
      rule_write_set(timing);
      rule_commit("per-bank set with T_RREFD 13 again", 1);

      // A refused commit that also names QOS leaves the QoS set unchanged
      rule_shadow.t_refi = 16'd2111;
      write_ok(T_REFI, 32'd2111);
      starve = data_t'(vif.qos_cfg.starve_cap);
      write_ok(16'h780, starve + 32'd1);
      rule_commit("per-bank commit with QOS below the rule", 0, 1);
      check(data_t'(vif.qos_cfg.starve_cap) == starve, "QoS set changed by a refused commit");
      write_ok(COMMIT, 32'h2);
      cycles(1);
      check(data_t'(vif.qos_cfg.starve_cap) == starve + 1, "QoS commit after a refused one");
      write_ok(16'h780, starve);
      write_ok(COMMIT, 32'h2);

      // A shadow that breaks the rule does not block a mode write
      rule_mode(0, "all-bank mode with a shadow below the rule");
      rule_mode(1, "per-bank mode with a shadow below the rule");

      // Random sets near the rule in each mode, and mode writes between them
      for (int mode = 0; mode < 2; mode++) begin
        timing = rule_active;
        timing.t_refi = 16'hFFFF;
        rule_write_set(timing);
        rule_commit($sformatf("longest T_REFI before mode %0d", mode));
        rule_mode(mode, $sformatf("mode %0d for the random sets", mode));
        for (int n = 0; n < 150; n++) begin
          int need;
          int refi;
          timing          = rule_active;
          timing.t_rp     = 8'($urandom_range(255, 1));
          timing.t_ras    = 8'($urandom_range(255, 1));
          timing.t_rd2pre = 8'($urandom_range(255, 1));
          timing.t_wr2pre = 8'($urandom_range(255, 1));
          timing.t_rrefd  = 8'($urandom_range(255, 1));
          timing.t_rfc_ab = 12'($urandom_range(4095, 1));
          timing.t_rfc_pb = 12'($urandom_range(4000, 1));
          timing.t_xp     = 8'($urandom_range(255, 1));
          timing.t_cke    = 8'($urandom_range(255, 1));
          timing.t_mod    = 8'($urandom_range(255, 1));
          timing.t_xs     = ($urandom_range(1, 0) == 0) ? 12'($urandom_range(4095, 1)) :
              12'($urandom_range(600, 1));
          need            = int'(refresh_need(timing, rule_per_bank));
          case ($urandom_range(
              3, 0
          ))
            0: refi = need - 1;
            1: refi = need;
            2: refi = need + 1;
            default: refi = $urandom_range(need + need / 2, need / 2);
          endcase
          timing.t_refi = 16'(refi);
          rule_write_set(timing);
          rule_commit($sformatf("random set %0d in mode %0d", n, mode), $urandom_range(1, 0));

          // A switch to the other mode, judged on the set just made active,
          // and back again, which the active set meets
          if ($urandom_range(3, 0) == 0) begin
            rule_mode(!mode, $sformatf("random mode write %0d", n));
            if (rule_per_bank != mode) begin
              rule_mode_switches++;
              rule_mode(mode, $sformatf("mode write %0d back", n));
            end else begin
              rule_mode_refusals++;
            end
          end
        end
      end
      $display(
          "test-regs: refresh rule, all-bank %0d accepted and %0d refused, per-bank %0d and %0d",
          rule_accepted[0], rule_refused[0], rule_accepted[1], rule_refused[1]);
      for (int mode = 0; mode < 2; mode++) begin
        check(rule_accepted[mode] > 10 && rule_refused[mode] > 10 && rule_edges[mode] > 10,
              $sformatf("refresh rule, mode %0d: too few commits at the edge", mode));
      end
      $display("test-regs: refresh rule, %0d mode writes accepted and %0d refused at random",
               rule_mode_switches, rule_mode_refusals);
      check(rule_mode_switches > 5 && rule_mode_refusals > 5, "refresh rule: too few mode writes");

      // Back to the reference set and all-bank mode
      rule_write_set(stk_pkg::STK_TIMING_REF);
      rule_commit("reference set");
      rule_mode(0, "all-bank mode at the end");
      check(vif.timing_shadow == stk_pkg::STK_TIMING_REF, "reference set after the rule test");
    endtask

    // ---- QoS commit ---------------------------------------------------------

    task automatic test_qos_commit();
      bit changed = 0;
      for (int t = 0; t < NUM_TENANTS; t++) write_ok(16'h700 + addr_t'(4 * t), data_t'(t + 10));
      for (int t = 0; t < NUM_TENANTS; t++) begin
        check(vif.qos_cfg.quantum[t] == 8'd1, "quantum applied before COMMIT.QOS");
      end
      fork
        write_ok(COMMIT, 32'h2);
        begin
          for (int i = 0; i < 8; i++) begin
            int unsigned updated = 0;
            @(negedge vif.clk_i);
            for (int t = 0; t < NUM_TENANTS; t++) updated += (vif.qos_cfg.quantum[t] == t + 10);
            check(updated == 0 || updated == NUM_TENANTS, $sformatf(
                  "%0d of 8 quanta updated in one cycle", updated));
            if (updated == NUM_TENANTS) changed = 1;
          end
        end
      join
      check(changed, "COMMIT.QOS did not apply the quanta");
      for (int t = 0; t < NUM_TENANTS; t++) write_ok(16'h700 + addr_t'(4 * t), 32'd1);
      write_ok(COMMIT, 32'h2);
      cycles(1);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        check(vif.qos_cfg.quantum[t] == 8'd1, "quantum after restore");
      end
    endtask


    // ---- Starvation cap range -----------------------------------------------

    localparam addr_t STARVE_CAP = 16'h780;
    localparam data_t STARVE_CAP_RESET = 32'h400;

    // A refused write of 0 must leave both the shadow and the committed cap
    task automatic starve_commit(data_t value, string what);
      write_ok(COMMIT, 32'h2);
      cycles(1);
      check(data_t'(vif.qos_cfg.starve_cap) == value, $sformatf(
            "starve_cap %0d after COMMIT.QOS %s, expected %0d", vif.qos_cfg.starve_cap, what, value
            ));
    endtask

    task automatic test_starve_cap();
      write_ok(STARVE_CAP, 32'd1);
      read_expect(STARVE_CAP, 32'd1, "STARVE_CAP after a write of 1");
      starve_commit(32'd1, "with 1");

      write_err(STARVE_CAP, 32'd0);
      read_expect(STARVE_CAP, 32'd1, "STARVE_CAP after a write of 0 over 1");
      starve_commit(32'd1, "after a write of 0 over 1");

      write_ok(STARVE_CAP, 32'd65535);
      read_expect(STARVE_CAP, 32'd65535, "STARVE_CAP after a write of 65535");
      starve_commit(32'd65535, "with 65535");

      write_err(STARVE_CAP, 32'h0001_0000);
      read_expect(STARVE_CAP, 32'd65535, "STARVE_CAP after a write of 0 with bit 16 set");
      write_err(STARVE_CAP, 32'd0);
      read_expect(STARVE_CAP, 32'd65535, "STARVE_CAP after a write of 0 over 65535");
      starve_commit(32'd65535, "after a write of 0 over 65535");

      write_ok(STARVE_CAP, STARVE_CAP_RESET);
      starve_commit(STARVE_CAP_RESET, "after restore");
      read_all("after STARVE_CAP test", 0);
    endtask

    // ---- Admissible tenants ---------------------------------------------------
    // A COMMIT.QOS is refused whole while some tenant of the shadow has
    // TOKEN_RATE 0 with WORK_CONSERVING clear.

    localparam addr_t TOKEN_RATE = 16'h720;
    localparam addr_t TENANT_QOS = 16'h760;
    localparam data_t TENANT_QOS_RESET = 32'h4001;
    localparam addr_t T_RC = 16'h110;

    stk_qos_cfg_t admit_cfg;

    function automatic bit admissible(stk_qos_cfg_t cfg);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (cfg.token_rate[t] == '0 && !cfg.work_conserving[t]) return 0;
      end
      return 1;
    endfunction

    task automatic admit_write_rate(int tenant, int unsigned rate);
      write_ok(TOKEN_RATE + addr_t'(4 * tenant), data_t'(rate));
      admit_cfg.token_rate[tenant] = TOKEN_RATE_W'(rate);
    endtask

    task automatic admit_write_wc(int tenant, bit wc);
      write_ok(TENANT_QOS + addr_t'(4 * tenant), (TENANT_QOS_RESET & ~32'h1) | data_t'(wc));
      admit_cfg.work_conserving[tenant] = wc;
    endtask

    // A refused commit changes no active set and gives no timing pulse or
    // erasure load
    task automatic admit_refused(data_t commit, string what);
      stk_qos_cfg_t   old_qos = vif.qos_cfg;
      stk_timing_t    old_timing = vif.timing_shadow;
      stk_lane_mask_t old_mask[4];
      int unsigned    pulses = 0;
      int unsigned    loads = 0;
      for (int c = 0; c < vif.NUM_CH; c++) old_mask[c] = vif.erasure_mask[c];
      fork
        write_err(COMMIT, commit);
        repeat (8) begin
          @(negedge vif.clk_i);
          pulses += vif.timing_commit;
          for (int c = 0; c < vif.NUM_CH; c++) loads += vif.erasure_load[c];
        end
      join
      check(vif.qos_cfg == old_qos, $sformatf("%s: QoS set changed by a refused commit", what));
      check(vif.timing_shadow == old_timing && pulses == 0, $sformatf(
            "%s: timing set changed by a refused commit (%0d pulses)", what, pulses));
      check(loads == 0, $sformatf("%s: %0d erasure loads after a refused commit", what, loads));
      for (int c = 0; c < vif.NUM_CH; c++) begin
        check(vif.erasure_mask[c] == old_mask[c], $sformatf(
              "%s: erasure mask %0d changed by a refused commit", what, c));
      end
    endtask

    task automatic admit_accepted(data_t commit, string what);
      write_ok(COMMIT, commit);
      cycles(1);
      check(vif.qos_cfg == admit_cfg, $sformatf("%s: QoS set after an accepted commit", what));
    endtask

    // A shadow write right before the commit, so the commit's setup phase is
    // the cycle after the write's access phase
    task automatic admit_pair(addr_t addr, data_t value, bit accept, string what);
      bit           write_err;
      bit           commit_err;
      stk_qos_cfg_t old_qos = vif.qos_cfg;
      apb.write_pair(addr, value, COMMIT, 32'h2, write_err, commit_err);
      check(!write_err, $sformatf("%s: shadow write refused", what));
      check(commit_err == !accept, $sformatf(
            "%s: back-to-back COMMIT.QOS gave PSLVERR %0d, expected %0d", what, commit_err, !accept
            ));
      cycles(1);
      check(vif.qos_cfg == (accept ? admit_cfg : old_qos), $sformatf(
            "%s: QoS set after a back-to-back commit", what));
    endtask

    task automatic test_qos_admission();
      stk_qos_cfg_t active;

      admit_cfg = vif.qos_cfg;
      check(admit_cfg == STK_QOS_CFG_RESET, "QoS set before the admission test");

      // A timing set that meets the refresh rule and a one-lane mask per
      // channel wait in the shadows, so a refused commit has parts to drop
      write_ok(T_RC, 32'd70);
      for (int c = 0; c < vif.NUM_CH; c++) write_ok(16'h800 + addr_t'(16 * c), 32'h1 << c);

      for (int t = 0; t < NUM_TENANTS; t++) begin
        int    c = t % vif.NUM_CH;
        string what;

        // TOKEN_RATE 0 with WORK_CONSERVING clear, alone and with other parts
        admit_write_wc(t, 0);
        admit_write_rate(t, 0);
        check(!admissible(admit_cfg), "admission model");
        what = $sformatf("tenant %0d, TOKEN_RATE 0, WORK_CONSERVING clear", t);
        admit_refused(32'h2, {what, ", COMMIT.QOS"});
        admit_refused(32'h3, {what, ", COMMIT.QOS and TIMING"});
        admit_refused(32'h2 | (32'h10 << c), $sformatf("%s, COMMIT.QOS and ERASURE %0d", what, c));
        admit_refused(32'hF3, {what, ", every COMMIT bit"});
        read_expect(TOKEN_RATE + addr_t'(4 * t), 32'h0, {what, ", TOKEN_RATE shadow"});
        read_expect(TENANT_QOS + addr_t'(4 * t), TENANT_QOS_RESET & ~32'h1, {
                    what, ", TENANT_QOS shadow"});

        // WORK_CONSERVING set makes TOKEN_RATE 0 legal
        admit_write_wc(t, 1);
        admit_accepted(32'h2, $sformatf("tenant %0d, TOKEN_RATE 0, WORK_CONSERVING set", t));

        // Clearing it again right before a commit is seen by that commit
        admit_pair(TENANT_QOS + addr_t'(4 * t), TENANT_QOS_RESET & ~32'h1, 0, $sformatf(
                   "tenant %0d, WORK_CONSERVING cleared before the commit", t));
        admit_cfg.work_conserving[t] = 0;

        // TOKEN_RATE 1 with WORK_CONSERVING clear is legal
        admit_cfg.token_rate[t] = TOKEN_RATE_W'(1);
        admit_pair(TOKEN_RATE + addr_t'(4 * t), 32'd1, 1, $sformatf(
                   "tenant %0d, TOKEN_RATE 1 written before the commit", t));

        // Back to TOKEN_RATE 0, then WORK_CONSERVING set right before the commit
        admit_write_rate(t, 0);
        admit_refused(32'h2, $sformatf("tenant %0d, TOKEN_RATE 0 again", t));
        admit_cfg.work_conserving[t] = 1;
        admit_pair(TENANT_QOS + addr_t'(4 * t), TENANT_QOS_RESET, 1, $sformatf(
                   "tenant %0d, WORK_CONSERVING set before the commit", t));

        // Restore the tenant
        admit_write_rate(t, 32'h400);
        admit_accepted(32'h2, $sformatf("tenant %0d restored", t));
      end

      // Two tenants never admitted: the commit waits for both to be fixed
      admit_write_wc(2, 0);
      admit_write_rate(2, 0);
      admit_write_wc(6, 0);
      admit_write_rate(6, 0);
      admit_refused(32'h2, "tenants 2 and 6 never admitted");
      admit_write_rate(2, 32'd7);
      admit_refused(32'h2, "tenant 6 never admitted");
      admit_write_wc(6, 1);
      admit_accepted(32'h2, "tenants 2 and 6 fixed");

      // Commits that do not name QOS are not judged on the QoS shadow
      active = vif.qos_cfg;
      admit_write_wc(6, 0);
      write_ok(COMMIT, 32'h1);
      cycles(2);
      check(vif.timing_shadow.t_rc == 8'd70, "COMMIT.TIMING with a QoS shadow never admitting");
      check(vif.qos_cfg == active, "COMMIT.TIMING applied the QoS shadow");
      write_ok(COMMIT, 32'hF0);
      cycles(4);
      for (int c = 0; c < vif.NUM_CH; c++) begin
        check(vif.erasure_mask[c] == stk_lane_mask_t'(1 << c), $sformatf(
              "COMMIT.ERASURE with a QoS shadow never admitting, channel %0d", c));
      end

      // Restore
      admit_write_wc(2, 1);
      admit_write_wc(6, 1);
      admit_write_rate(2, 32'h400);
      admit_write_rate(6, 32'h400);
      admit_accepted(32'h2, "restore");
      check(vif.qos_cfg == STK_QOS_CFG_RESET, "QoS set after the admission test");
      write_ok(T_RC, 32'd65);
      for (int c = 0; c < vif.NUM_CH; c++) write_ok(16'h800 + addr_t'(16 * c), 32'h0);
      write_ok(COMMIT, 32'hF1);
      cycles(4);
      check(vif.timing_shadow == stk_pkg::STK_TIMING_REF, "timing set after the admission test");
      for (int c = 0; c < vif.NUM_CH; c++) begin
        check(vif.erasure_mask[c] == '0, $sformatf("erasure mask %0d after the admission test", c));
      end
      read_all("after admission test", 0);
    endtask

    // ---- Full QoS page and commit -------------------------------------------

    static function data_t junk(data_t field_mask);
      return data_t'($urandom) & ~field_mask;
    endfunction

    int unsigned qos_full_refusals;

    task automatic test_qos_full();
      stk_qos_cfg_t expect_cfg;
      stk_qos_cfg_t old_cfg;
      int unsigned  access_cycle;
      int unsigned  cycle;
      int unsigned  switch_cycle;
      bit           mixed;

      for (int round = 0; round < 3; round++) begin
        old_cfg    = vif.qos_cfg;
        expect_cfg = old_cfg;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          int unsigned quantum = $urandom_range(255, 1);
          int unsigned rate = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(4095, 0);
          int unsigned depth = $urandom_range(4095, 1);
          bit          wc = $urandom_range(1, 0);
          bit          lc = $urandom_range(1, 0);
          int unsigned cap = $urandom_range(64, 1);
          int unsigned rd_slots = $urandom_range(128, 1);
          int unsigned wr_lines = $urandom_range(64, 1);
          write_ok(16'h700 + addr_t'(4 * t), data_t'(quantum) | junk(32'hFF));
          write_ok(16'h720 + addr_t'(4 * t), data_t'(rate) | junk(32'hFFF));
          write_ok(16'h740 + addr_t'(4 * t), data_t'(depth) | junk(32'hFFF));
          write_ok(16'h760 + addr_t'(4 * t), data_t'(wc | lc << 1 | cap << 8) | junk(32'h7F03));
          write_ok(16'h7A0 + addr_t'(4 * t), data_t'(rd_slots | wr_lines << 16) | junk(32'h007F_00FF
                   ));
          expect_cfg.quantum[t]         = quantum;
          expect_cfg.token_rate[t]      = rate;
          expect_cfg.token_depth[t]     = depth;
          expect_cfg.work_conserving[t] = wc;
          expect_cfg.latency_class[t]   = lc;
          expect_cfg.entry_cap[t]       = cap;
          expect_cfg.rd_slot_cap[t]     = rd_slots;
          expect_cfg.wr_line_cap[t]     = wr_lines;
          read_expect(16'h700 + addr_t'(4 * t), quantum, "QUANTUM shadow");
          read_expect(16'h720 + addr_t'(4 * t), rate, "TOKEN_RATE shadow");
          read_expect(16'h740 + addr_t'(4 * t), depth, "TOKEN_DEPTH shadow");
          read_expect(16'h760 + addr_t'(4 * t), data_t'(wc | lc << 1 | cap << 8), "TENANT_QOS");
          read_expect(16'h7A0 + addr_t'(4 * t), data_t'(rd_slots | wr_lines << 16), "PORT_CAP");
        end
        begin
          int unsigned starve = $urandom_range(65535, 1);
          int unsigned reserve = $urandom_range(32, 0);
          int unsigned age_lc = $urandom_range(4095, 1);
          int unsigned age_rd = $urandom_range(4095, 1);
          int unsigned age_wr = $urandom_range(4095, 1);
          int unsigned high = $urandom_range(64, 1);
          int unsigned low = $urandom_range(high - 1, 0);
          int unsigned min_batch = $urandom_range(64, 1);
          int unsigned lc_wait = $urandom_range(4095, 1);
          int unsigned pass_max = $urandom_range(15, 0);
          write_ok(16'h780, data_t'(starve) | junk(32'hFFFF));
          write_ok(16'h784, data_t'(reserve) | junk(32'h7F));
          write_ok(16'h788, data_t'(age_lc) | junk(32'hFFF));
          write_ok(16'h78C, data_t'(age_rd) | junk(32'hFFF));
          write_ok(16'h790, data_t'(age_wr) | junk(32'hFFF));
          write_ok(16'h794, data_t'(high | low << 8 | min_batch << 16) | junk(32'h007F_7F7F));
          write_ok(16'h798, data_t'(lc_wait | pass_max << 16) | junk(32'h000F_0FFF));
          expect_cfg.starve_cap         = starve;
          expect_cfg.lc_reserve         = reserve;
          expect_cfg.sched.age_cap_lc   = age_lc;
          expect_cfg.sched.age_cap_rd   = age_rd;
          expect_cfg.sched.age_cap_wr   = age_wr;
          expect_cfg.sched.wr_high      = high;
          expect_cfg.sched.wr_low       = low;
          expect_cfg.sched.wr_min_batch = min_batch;
          expect_cfg.sched.lc_wait      = lc_wait;
          expect_cfg.sched.lc_pass_max  = pass_max;
          read_expect(16'h794, data_t'(high | low << 8 | min_batch << 16), "WR_BATCH shadow");
          read_expect(16'h798, data_t'(lc_wait | pass_max << 16), "LC_POLICY shadow");
          read_expect(16'h780, starve, "STARVE_CAP shadow");
          read_expect(16'h784, reserve, "LC_RESERVE shadow");
        end

        // Illegal writes leave the shadow as it was
        write_err(16'h780, junk(32'hFFFF));
        write_err(16'h794, 32'h0010_1010);
        write_err(16'h7A4, 32'h0040_0000);
        write_err(16'h764, 32'h0000_4100);
        read_expect(16'h780, expect_cfg.starve_cap, "STARVE_CAP after a write of 0");
        check(vif.qos_cfg == old_cfg, "QoS output changed by shadow writes");

        // A tenant never admitted is refused, then given tokens or
        // WORK_CONSERVING at random
        if (!admissible(expect_cfg)) begin
          write_err(COMMIT, 32'h2);
          cycles(1);
          check(vif.qos_cfg == old_cfg, "QoS output changed by a refused commit");
          qos_full_refusals++;
          for (int t = 0; t < NUM_TENANTS; t++) begin
            if (expect_cfg.token_rate[t] != '0 || expect_cfg.work_conserving[t]) continue;
            if ($urandom_range(1, 0) == 0) begin
              int unsigned rate = $urandom_range(4095, 1);
              write_ok(16'h720 + addr_t'(4 * t), data_t'(rate) | junk(32'hFFF));
              expect_cfg.token_rate[t] = rate;
            end else begin
              data_t qos = data_t'(1 | expect_cfg.latency_class[t] << 1 |
                                   expect_cfg.entry_cap[t] << 8);
              write_ok(16'h760 + addr_t'(4 * t), qos | junk(32'h7F03));
              expect_cfg.work_conserving[t] = 1;
            end
          end
        end
        check(admissible(expect_cfg), "random QoS set left a tenant never admitted");

        // The whole page is applied in the cycle after the COMMIT write
        access_cycle = 0;
        switch_cycle = 0;
        mixed = 0;
        cycle = 0;
        fork
          write_ok(COMMIT, 32'h2);
          repeat (8) begin
            @(negedge vif.clk_i);
            cycle++;
            if (vif.apb_req.psel && vif.apb_req.penable) access_cycle = cycle;
            if (vif.qos_cfg == expect_cfg && switch_cycle == 0) switch_cycle = cycle;
            if (vif.qos_cfg != expect_cfg && vif.qos_cfg != old_cfg) mixed = 1;
          end
        join
        check(!mixed, "QoS output seen half committed");
        check(access_cycle != 0 && switch_cycle == access_cycle + 1, $sformatf(
              "COMMIT.QOS in cycle %0d applied in cycle %0d", access_cycle, switch_cycle));
        check(vif.qos_cfg == expect_cfg, "QoS output after COMMIT.QOS");
      end

      $display("test-regs: random QoS sets, %0d commits refused for a tenant never admitted",
               qos_full_refusals);

      // Restore the reset values
      for (int t = 0; t < NUM_TENANTS; t++) begin
        write_ok(16'h700 + addr_t'(4 * t), 32'd1);
        write_ok(16'h720 + addr_t'(4 * t), 32'd1024);
        write_ok(16'h740 + addr_t'(4 * t), 32'd256);
        write_ok(16'h760 + addr_t'(4 * t), 32'h4001);
        write_ok(16'h7A0 + addr_t'(4 * t), 32'h0040_0080);
      end
      write_ok(16'h780, 32'd1024);
      write_ok(16'h784, 32'd0);
      write_ok(16'h788, 32'd64);
      write_ok(16'h78C, 32'd512);
      write_ok(16'h790, 32'd1024);
      write_ok(16'h794, 32'h0008_0820);
      write_ok(16'h798, 32'h0004_0020);
      write_ok(COMMIT, 32'h2);
      cycles(1);
      check(vif.qos_cfg == STK_QOS_CFG_RESET, "QoS output after restore");
      read_all("after QoS test", 0);
    endtask

    // ---- Power and scrub control --------------------------------------------

    task automatic test_power_scrub();
      write_ok(16'h900, 32'hFFFF_FFF5);
      write_ok(16'h904, 32'hABCD_0123);
      write_ok(16'h908, 32'h0012_3456);
      write_ok(16'h920, 32'h1);
      write_ok(16'h924, 32'hFF00_004D);
      write_ok(16'h928, 32'h07D0_000A);
      @(negedge vif.clk_i);
      check(
          vif.power_cfg.pd_enable && !vif.power_cfg.sr_enable && vif.power_cfg.sr_request &&
                vif.power_cfg.pd_idle == 16'h0123 && vif.power_cfg.sr_idle == 24'h12_3456,
          $sformatf("power_cfg_o = %p", vif.power_cfg));
      check(
          vif.scrub_cfg.enable && vif.scrub_cfg.interval == 24'd77 &&
                vif.scrub_cfg.row_first == 15'd10 && vif.scrub_cfg.row_last == 15'd2000,
          $sformatf("scrub_cfg_o = %p", vif.scrub_cfg));
      write_err(16'h928, 32'h0009_000A);
      write_ok(16'h928, 32'h000A_000A);
      read_expect(16'h928, 32'h000A_000A, "SCRUB_RANGE with FIRST equal to LAST");
      read_expect(16'h900, 32'h5, "POWER_CTRL");
      write_ok(16'h900, 32'h2);
      @(negedge vif.clk_i);
      check(!vif.power_cfg.pd_enable && vif.power_cfg.sr_enable && !vif.power_cfg.sr_request,
            "POWER_CTRL.SR_EN alone");

      // Power state per channel
      vif.power_state[0] <= POWER_DOWN;
      vif.power_state[1] <= POWER_SELF;
      vif.power_state[2] <= POWER_ACTIVE;
      vif.power_state[3] <= POWER_DOWN;
      read_expect(16'h90C, 32'h0000_0029, "POWER_STATUS");
      for (int c = 0; c < 4; c++) vif.power_state[c] <= POWER_ACTIVE;
      read_expect(16'h90C, 32'h0, "POWER_STATUS all active");

      // Scrub pass pulses, several in one cycle
      for (int k = 0; k < 4; k++) begin
        @(negedge vif.clk_i);
        for (int c = 0; c < 4; c++) vif.scrub_pass[c] <= (c >= k);
      end
      @(negedge vif.clk_i);
      vif.scrub_pass <= '0;
      for (int c = 0; c < 4; c++) begin
        read_expect(16'h930 + addr_t'(4 * c), data_t'(c + 1), $sformatf("SCRUB_PASSES[%0d]", c));
      end
      read_expect(IRQ_STATUS, 32'h100, "SCRUB_PASS interrupt");
      write_ok(IRQ_STATUS, 32'h100);

      // Restore
      write_ok(16'h900, 32'h0);
      write_ok(16'h904, 32'd64);
      write_ok(16'h908, 32'd65536);
      write_ok(16'h920, 32'h0);
      write_ok(16'h924, 32'd4096);
      write_ok(16'h928, 32'h7FFF_0000);
      @(negedge vif.clk_i);
      check(vif.power_cfg == stk_regs_pkg::POWER_CFG_RESET, "power_cfg_o after restore");
      check(vif.scrub_cfg == stk_regs_pkg::SCRUB_CFG_RESET, "scrub_cfg_o after restore");
      for (int c = 0; c < 4; c++) expected[16'h930+addr_t'(4*c)] = data_t'(c + 1);
      read_all("after power and scrub test", 0);
    endtask

    // ---- Error log and poison record ----------------------------------------

    task automatic count_pulses(int unsigned window, output int unsigned pops,
                                output int unsigned clears);
      pops   = 0;
      clears = 0;
      repeat (window) begin
        @(negedge vif.clk_i);
        pops += vif.elog_pop;
        clears += vif.elog_drops_clear;
      end
    endtask

    task automatic test_elog_poison();
      stk_elog_entry_t head;
      int unsigned     pops;
      int unsigned     clears;

      head                = '0;
      head.channel        = 2'd3;
      head.loc.row        = 15'h5A5A;
      head.loc.column     = 4'hC;
      head.loc.bank       = 2'd2;
      head.loc.bank_group = 2'd1;
      head.ecc_class      = ECC_UNCORRECTABLE;
      head.missing        = 1'b1;
      head.scrub          = 1'b0;
      head.record         = 1'b1;
      head.errors         = 4'd5;
      head.erasures       = 4'd7;
      vif.elog_head <= head;

      // Nothing reads through while the log is empty
      read_expect(16'h940, 32'h0, "ELOG_STATUS empty");
      read_expect(16'h944, 32'h0, "ELOG_ADDR empty");
      read_expect(16'h948, 32'h0, "ELOG_INFO empty");
      fork
        write_ok(16'h94C, 32'h1);
        count_pulses(6, pops, clears);
      join
      check(pops == 0, "pop of an empty log");

      vif.elog_count <= 6'd32;
      read_expect(16'h940, 32'h0000_0120, "ELOG_STATUS full");
      read_expect(16'h944, {6'd0, 2'd3, 1'b0, 2'd1, 2'd2, 4'hC, 15'h5A5A}, "ELOG_ADDR");
      read_expect(16'h948, {16'd0, 4'd7, 4'd5, 3'd0, 1'b1, 1'b0, 1'b1, 2'd2}, "ELOG_INFO");
      head.missing   = 1'b0;
      head.scrub     = 1'b1;
      head.record    = 1'b0;
      head.ecc_class = ECC_CORRECTED;
      vif.elog_head <= head;
      read_expect(16'h948, {16'd0, 4'd7, 4'd5, 3'd0, 1'b0, 1'b1, 1'b0, 2'd1}, "ELOG_INFO scrub");

      fork
        write_ok(16'h94C, 32'h1);
        count_pulses(6, pops, clears);
      join
      check(pops == 1 && clears == 0, $sformatf("%0d pops for one ELOG_POP", pops));
      fork
        write_ok(16'h94C, 32'hFFFF_FFFE);
        count_pulses(6, pops, clears);
      join
      check(pops == 0, "ELOG_POP without bit 0 popped");
      vif.elog_count <= 6'd0;

      // Drops read through and any write clears them
      vif.elog_drops <= 32'd77;
      read_expect(16'h950, 32'd77, "ELOG_DROPS");
      fork
        write_ok(16'h950, 32'h0);
        count_pulses(6, pops, clears);
      join
      check(clears == 1 && pops == 0, $sformatf("%0d clears for one ELOG_DROPS write", clears));
      read_expect(16'h950, 32'd0, "ELOG_DROPS after a write");

      // Log overflow interrupt
      @(negedge vif.clk_i);
      vif.elog_overflow <= 1'b1;
      @(negedge vif.clk_i);
      vif.elog_overflow <= 1'b0;
      read_expect(IRQ_STATUS, 32'h4, "LOG_OVERFLOW interrupt");
      write_ok(IRQ_STATUS, 32'h4);

      // Poison record status, overflow sticky until reset
      vif.record_complete <= 4'b0101;
      vif.record_overflow <= 4'b0010;
      read_expect(16'h960, 32'h0000_0025, "POISON_STATUS");
      read_expect(IRQ_STATUS, 32'h8, "RECORD_OVERFLOW interrupt");
      write_ok(IRQ_STATUS, 32'h8);
      read_expect(IRQ_STATUS, 32'h0, "a held overflow level does not set the bit again");
      vif.record_overflow <= 4'b0000;
      vif.record_complete <= 4'b0000;
      read_expect(16'h960, 32'h0000_0020, "RECORD_OVERFLOW sticky");
      write_ok(16'h964, 32'h0000_0003);
      read_expect(16'h964, 32'h0000_0001,
                  "POISON_CTRL keeps no CLEAN bit of an overflowed channel");
      read_expect(16'h960, 32'h0000_0021, "POISON_STATUS with CLEAN and an overflow");
      write_ok(16'h964, 32'h0000_0000);
      vif.record_overflow <= 4'b1000;
      read_expect(IRQ_STATUS, 32'h8, "RECORD_OVERFLOW on a second channel");
      vif.record_overflow <= 4'b0000;
      write_ok(IRQ_STATUS, 32'h8);
      expected[16'h960] = 32'h0000_00A0;

      // Refresh overrun on its rising edge
      write_ok(IRQ_ENABLE, 32'h80);
      vif.ref_overrun <= 4'b0100;
      @(negedge vif.clk_i);
      @(negedge vif.clk_i);
      check(vif.irq, "irq_o for REFRESH_OVERRUN");
      write_ok(IRQ_STATUS, 32'h80);
      read_expect(IRQ_STATUS, 32'h0, "a held overrun level does not set the bit again");
      check(!vif.irq, "irq_o after REFRESH_OVERRUN cleared");
      vif.ref_overrun <= 4'b0000;
      write_ok(IRQ_ENABLE, 32'h0);
      vif.elog_head <= '0;
      read_all("after error log test", 0);
    endtask

    // ---- Eight-lane erasure commit ------------------------------------------

    task automatic test_erasure_record();
      int unsigned loads[4];

      vif.record_complete <= 4'b1101;
      write_ok(16'h810, 32'h0000_00FF);
      fork
        write_err(COMMIT, 32'h20);
        count_loads(8, loads);
      join
      check(loads[1] == 0 && vif.erasure_mask[1] == '0,
            "eight-lane commit accepted without a complete record");
      write_ok(16'h800, 32'h0000_00FF);
      write_err(COMMIT, 32'h30);
      check(vif.erasure_mask[0] == '0, "refused commit of two channels loaded channel 0");
      write_ok(16'h810, 32'h0000_007F);
      fork
        write_ok(COMMIT, 32'h20);
        count_loads(8, loads);
      join
      check(loads[1] == 1 && vif.erasure_mask[1] == 72'h7F, "seven-lane commit");
      write_ok(16'h818, 32'h0000_0080);
      write_err(COMMIT, 32'h20);
      check(vif.erasure_mask[1] == 72'h7F, "eight lanes over two words accepted");
      vif.record_complete <= 4'b0010;
      fork
        write_ok(COMMIT, 32'h20);
        count_loads(8, loads);
      join
      check(loads[1] == 1 && vif.erasure_mask[1] == {8'h80, 64'h7F},
            "eight-lane commit with a complete record");

      // POISON_CTRL.CLEAN stands in for a complete pass
      vif.record_complete <= 4'b0000;
      write_ok(16'h800, 32'h0000_00FF);
      write_err(COMMIT, 32'h10);
      write_ok(16'h964, 32'h0000_0001);
      read_expect(16'h964, 32'h0000_0001, "POISON_CTRL");
      read_expect(16'h960, 32'h0000_0001, "POISON_STATUS with CLEAN");
      fork
        write_ok(COMMIT, 32'h10);
        count_loads(8, loads);
      join
      check(loads[0] == 1 && vif.erasure_mask[0] == 72'hFF, "eight-lane commit with CLEAN set");
      write_ok(16'h964, 32'h0000_0000);
      read_expect(16'h960, 32'h0000_0000, "POISON_STATUS after CLEAN cleared");

      // Restore
      for (int c = 0; c < 4; c++) begin
        for (int w = 0; w < 3; w++) write_ok(16'h800 + addr_t'(16 * c + 4 * w), 32'h0);
      end
      write_ok(COMMIT, 32'hF0);
      cycles(2);
      vif.record_complete <= '0;
      read_all("after eight-lane erasure test", 0);
    endtask

    // ---- Tenant counters ------------------------------------------------------

    task automatic monitor();
      forever begin
        stk_bw_evt_t     bw         [];
        stk_lat_sample_t lat        [];
        bit              snapshot;
        bit              clear;
        int              edge_index;
        int unsigned     edge_value;
        @(posedge vif.clk_i);
        if (!vif.rst_ni) begin
          counters.reset();
          continue;
        end
        bw  = new[vif.NUM_CH];
        lat = new[vif.NUM_PORTS];
        foreach (bw[c]) bw[c] = vif.bw_evt[c];
        foreach (lat[p]) lat[p] = vif.lat_sample[p];
        snapshot   = 0;
        clear      = 0;
        edge_index = -1;
        edge_value = 0;
        if (vif.apb_req.psel && vif.apb_req.penable && vif.apb_req.pwrite) begin
          if (vif.apb_req.paddr == CNT_CTRL) begin
            snapshot = vif.apb_req.pwdata[0];
            clear    = vif.apb_req.pwdata[0] && vif.apb_req.pwdata[1];
          end
          if (vif.apb_req.paddr >= HIST_EDGE && vif.apb_req.paddr < HIST_EDGE + 60 &&
              vif.apb_req.paddr[1:0] == 2'b00) begin
            edge_index = (vif.apb_req.paddr - HIST_EDGE) / 4;
            edge_value = vif.apb_req.pwdata[15:0];
          end
        end
        counters.step(snapshot, clear, bw, lat, edge_index, edge_value);
      end
    endtask

    // Error log as stk_elog keeps it: a pop in cycle N removes the head at the
    // end of N. Active only while log_model_on is set.
    task automatic elog_model();
      forever begin
        @(posedge vif.clk_i);
        if (!vif.rst_ni || !log_model_on) continue;
        if (vif.elog_pop) begin
          log_pops++;
          if (log_entries.size() > 0) void'(log_entries.pop_front());
        end
        vif.elog_count <= 6'(log_entries.size());
        vif.elog_head  <= (log_entries.size() > 0) ? log_entries[0] : '0;
      end
    endtask

    static function data_t elog_addr_of(stk_elog_entry_t entry);
      return {
        6'd0,
        entry.channel,
        1'b0,
        entry.loc.bank_group,
        entry.loc.bank,
        entry.loc.column,
        entry.loc.row
      };
    endfunction

    static function data_t elog_info_of(stk_elog_entry_t entry);
      return {
        16'd0,
        entry.erasures,
        entry.errors,
        3'd0,
        entry.record,
        entry.scrub,
        entry.missing,
        2'(entry.ecc_class)
      };
    endfunction

    task automatic elog_drops_model();
      forever begin
        @(posedge vif.clk_i);
        if (vif.rst_ni && vif.elog_drops_clear) vif.elog_drops <= '0;
      end
    endtask

    task automatic check_counters(string what);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        addr_t base = LINES + addr_t'(16 * t);
        read_expect(base + 0, data_t'(counters.rd_snap[t]), $sformatf("RD_LINES_LO[%0d] %s", t, what
                    ));
        read_expect(base + 4, data_t'(counters.rd_snap[t] >> 32), $sformatf(
                    "RD_LINES_HI[%0d] %s", t, what));
        read_expect(base + 8, data_t'(counters.wr_snap[t]), $sformatf("WR_LINES_LO[%0d] %s", t, what
                    ));
        read_expect(base + 12, data_t'(counters.wr_snap[t] >> 32), $sformatf(
                    "WR_LINES_HI[%0d] %s", t, what));
        for (int b = 0; b < HIST_BINS; b++) begin
          read_expect(HIST + addr_t'(64 * t + 4 * b), data_t'(counters.hist_snap[t][b]), $sformatf(
                      "HIST[%0d][%0d] %s", t, b, what));
        end
      end
    endtask

    function longint unsigned hist_snap_total();
      longint unsigned total = 0;
      foreach (counters.hist_snap[t, b]) total += counters.hist_snap[t][b];
      return total;
    endfunction

    task automatic idle_traffic();
      @(negedge vif.clk_i);
      for (int c = 0; c < vif.NUM_CH; c++) vif.bw_evt[c] <= '0;
      for (int p = 0; p < vif.NUM_PORTS; p++) vif.lat_sample[p] <= '0;
    endtask

    task automatic test_counters_directed();
      data_t           value;
      longint unsigned driven;

      // Every port returns a read of tenant 5 into bin 3 in every cycle
      for (int k = 0; k < 10; k++) begin
        @(negedge vif.clk_i);
        for (int p = 0; p < vif.NUM_PORTS; p++) begin
          vif.lat_sample[p] <= '{valid: 1'b1, tenant: 3'd5, cycles: 16'd45};
        end
      end
      // Every channel admits a line of tenant 2 in every cycle
      for (int k = 0; k < 7; k++) begin
        @(negedge vif.clk_i);
        for (int p = 0; p < vif.NUM_PORTS; p++) vif.lat_sample[p] <= '0;
        for (int c = 0; c < vif.NUM_CH; c++)
        vif.bw_evt[c] <= '{valid: 1'b1, write: k[0], tenant: 3'd2};
      end
      idle_traffic();
      cycles(2);

      // Reads return the snapshot, which is still empty
      read_expect(HIST + 16'h140 + 16'hC, 32'h0, "HIST[5][3] before a snapshot");
      read_expect(LINES + 16'h20, 32'h0, "RD_LINES_LO[2] before a snapshot");
      write_read_expect(CNT_CTRL, 32'h1, HIST + 16'h140 + 16'hC, data_t'(10 * vif.NUM_PORTS),
                        "HIST[5][3] burst");
      read_expect(LINES + 16'h20, data_t'(4 * vif.NUM_CH), "RD_LINES_LO[2] four a cycle");
      read_expect(LINES + 16'h28, data_t'(3 * vif.NUM_CH), "WR_LINES_LO[2] four a cycle");
      check_counters("after bursts");

      // Bins at both ends and on the edges themselves
      @(negedge vif.clk_i);
      for (int p = 0; p < vif.NUM_PORTS; p++) begin
        int unsigned cycles_value[8] = '{0, 24, 25, 136, 137, 16'hFFFF, 32, 33};
        vif.lat_sample[p] <= '{valid: 1'b1, tenant: 3'(p), cycles: 16'(cycles_value[p])};
      end
      idle_traffic();
      cycles(2);
      write_ok(CNT_CTRL, 32'h1);
      check_counters("after edge samples");

      // Snapshot with clear while events arrive in the cycle of the write
      fork
        write_ok(CNT_CTRL, 32'h3);
        begin
          do @(negedge vif.clk_i); while (!(vif.apb_req.psel && vif.apb_req.penable));
          for (int p = 0; p < vif.NUM_PORTS; p++) begin
            vif.lat_sample[p] <= '{valid: 1'b1, tenant: 3'd7, cycles: 16'd200};
          end
          for (int c = 0; c < vif.NUM_CH; c++)
          vif.bw_evt[c] <= '{valid: 1'b1, write: 1'b1, tenant: 3'd7};
          @(negedge vif.clk_i);
          for (int p = 0; p < vif.NUM_PORTS; p++) vif.lat_sample[p] <= '0;
          for (int c = 0; c < vif.NUM_CH; c++) vif.bw_evt[c] <= '0;
        end
      join
      check(counters.hist_snap[7][15] == 0 && counters.hist_live[7][15] == vif.NUM_PORTS,
            "reference model: events of the clear cycle not in the new interval");
      check_counters("after snapshot and clear");
      write_read_expect(CNT_CTRL, 32'h1, LINES + 16'h78, data_t'(vif.NUM_CH),
                        "WR_LINES_LO[7] after the clear");
      read_expect(HIST + 16'h1C0 + 16'h3C, data_t'(vif.NUM_PORTS), "HIST[7][15] after the clear");
      read_expect(LINES + 16'h78, data_t'(vif.NUM_CH), "WR_LINES_LO[7] after the clear");
      check_counters("after the interval following a clear");

      // CLEAR alone does nothing
      write_ok(CNT_CTRL, 32'h2);
      write_ok(CNT_CTRL, 32'h1);
      read_expect(LINES + 16'h78, data_t'(vif.NUM_CH), "WR_LINES_LO[7] after CLEAR alone");

      // Every sample counted: totals equal the samples driven
      write_ok(CNT_CTRL, 32'h3);
      write_ok(CNT_CTRL, 32'h3);
      driven = 0;
      for (int k = 0; k < 200; k++) begin
        @(negedge vif.clk_i);
        for (int p = 0; p < vif.NUM_PORTS; p++) begin
          bit valid = ($urandom_range(3, 0) != 0);
          vif.lat_sample[p] <= '{
              valid: valid,
              tenant: 3'($urandom),
              cycles: 16'($urandom_range(160, 0))
          };
          driven += valid;
        end
      end
      idle_traffic();
      cycles(2);
      write_ok(CNT_CTRL, 32'h1);
      check(hist_snap_total() == driven, $sformatf(
            "reference model: %0d samples binned, %0d driven", hist_snap_total(), driven));
      begin
        longint unsigned total = 0;
        for (int t = 0; t < NUM_TENANTS; t++) begin
          for (int b = 0; b < HIST_BINS; b++) begin
            read_value(HIST + addr_t'(64 * t + 4 * b), value);
            total += value;
          end
        end
        check(total == driven, $sformatf("histogram total %0d, %0d samples driven", total, driven));
      end
      write_ok(CNT_CTRL, 32'h3);
      write_ok(CNT_CTRL, 32'h3);
      check_counters("after clearing");
    endtask

    // Random events on every input while software snapshots, clears and moves
    // the edges.
    task automatic drive_random_traffic(int unsigned load);
      while (traffic_on) begin
        @(negedge vif.clk_i);
        for (int c = 0; c < vif.NUM_CH; c++) begin
          vif.bw_evt[c] <= '{
              valid: ($urandom_range(99, 0) < load),
              write: $urandom_range(1, 0),
              tenant: ($urandom_range(3, 0) == 0) ? 3'd1 : 3'($urandom)
          };
        end
        for (int p = 0; p < vif.NUM_PORTS; p++) begin
          vif.lat_sample[p] <= '{
              valid: ($urandom_range(99, 0) < load),
              tenant: ($urandom_range(3, 0) == 0) ? 3'd1 : 3'($urandom),
              cycles: ($urandom_range(9, 0) == 0) ? 16'($urandom) : 16'($urandom_range(200, 0))
          };
        end
      end
      idle_traffic();
    endtask

    task automatic test_counters_random(int unsigned rounds);
      traffic_on = 1;
      fork
        drive_random_traffic(70);
        begin
          for (int unsigned round = 0; round < rounds; round++) begin
            int unsigned choice = $urandom_range(9, 0);
            if (choice < 3) begin
              int unsigned t = $urandom_range(NUM_TENANTS - 1, 0);
              int unsigned b = $urandom_range(HIST_BINS - 1, 0);
              data_t       value;
              bit          write_err;
              bit          read_err;
              apb.write_read(CNT_CTRL, 32'h1, HIST + addr_t'(64 * t + 4 * b), value, write_err,
                             read_err);
              check(!write_err && !read_err && value == data_t'(counters.hist_snap[t][b]),
                    $sformatf(
                    "HIST[%0d][%0d] right after a snapshot under traffic: 0x%08h, expected 0x%08h",
                    t,
                    b,
                    value,
                    counters.hist_snap[t][b]
                    ));
            end else if (choice < 6) begin
              write_ok(CNT_CTRL, 32'h3);
            end else if (choice < 7) begin
              write_ok(CNT_CTRL, 32'h2);
            end else if (choice < 9) begin
              int unsigned index = $urandom_range(14, 0);
              data_t value = ($urandom_range(
                  3, 0
              ) == 0) ? data_t'($urandom) : data_t'($urandom_range(
                  200, 0
              ));
              write_read_expect(HIST_EDGE + addr_t'(4 * index), value,
                                HIST_EDGE + addr_t'(4 * index), value & 32'hFFFF, "HIST_EDGE");
            end else begin
              int unsigned t = $urandom_range(NUM_TENANTS - 1, 0);
              int unsigned b = $urandom_range(HIST_BINS - 1, 0);
              read_expect(HIST + addr_t'(64 * t + 4 * b), data_t'(counters.hist_snap[t][b]),
                          $sformatf("HIST[%0d][%0d] under traffic", t, b));
            end
            // The model is checked whole now and then, under traffic
            if (round % 16 == 15) check_counters($sformatf("random round %0d", round));
          end
          traffic_on = 0;
        end
      join
      cycles(3);
      write_ok(CNT_CTRL, 32'h1);
      check_counters("after random traffic");
      check(counters.samples_total > 1000 && counters.events_total > 1000, $sformatf(
            "random counter test drove %0d samples and %0d events",
            counters.samples_total,
            counters.events_total
            ));

      // Restore edges and clear
      for (int i = 0; i < 15; i++) write_ok(HIST_EDGE + addr_t'(4 * i), data_t'(24 + 8 * i));
      write_ok(CNT_CTRL, 32'h3);
      write_ok(CNT_CTRL, 32'h3);
      check_counters("after random test clean-up");
      read_all("after counter tests", 0);
    endtask

    // ---- Erasure masks ------------------------------------------------------

    task automatic count_loads(int unsigned window, output int unsigned loads[4]);
      foreach (loads[c]) loads[c] = 0;
      repeat (window) begin
        @(negedge vif.clk_i);
        for (int c = 0; c < 4; c++) loads[c] += vif.erasure_load[c];
      end
    endtask

    task automatic test_erasure();
      int unsigned loads   [4];
      data_t       status;
      int unsigned commits;

      // Every channel's poison record complete, so eight lanes are legal
      vif.record_complete <= '1;

      // Nine lanes in one word, then spread over three words
      write_ok(16'h810, 32'h0000_01FF);
      fork
        write_err(COMMIT, 32'h21);
        count_loads(8, loads);
      join
      check(loads[1] == 0 && vif.erasure_mask[1] == '0, "refused commit loaded a mask");
      check(vif.timing_shadow == stk_pkg::STK_TIMING_REF, "refused commit moved timing");
      write_ok(16'h810, 32'h0000_0001);
      write_ok(16'h814, 32'h0000_00F0);
      write_ok(16'h818, 32'h0000_00F0);
      write_err(COMMIT, 32'h20);
      check(vif.erasure_mask[1] == '0, "refused commit changed the active mask");

      // Exactly eight lanes
      write_ok(16'h818, 32'h0000_0070);
      fork
        write_ok(COMMIT, 32'h20);
        count_loads(8, loads);
      join
      check(loads[1] == 1 && loads[0] == 0 && loads[2] == 0 && loads[3] == 0, $sformatf(
            "loads after commit of channel 1: %p", loads));
      check(vif.erasure_mask[1] == {8'h70, 32'h0000_00F0, 32'h0000_0001}, $sformatf(
            "erasure_mask_o[1] = 0x%018h", vif.erasure_mask[1]));

      // Commit while the decoder is busy waits for it
      vif.erasure_busy[1] <= 1'b1;
      write_ok(16'h818, 32'h0);
      write_ok(16'h814, 32'h0);
      fork
        write_ok(COMMIT, 32'h20);
        count_loads(8, loads);
      join
      check(loads[1] == 0, "mask loaded while the decoder was busy");
      read_value(STATUS, status);
      check(status[5], "ERASURE_PENDING clear while a commit waits");
      vif.erasure_busy[1] <= 1'b0;
      count_loads(4, loads);
      check(loads[1] == 1 && vif.erasure_mask[1] == 72'h1, "held commit did not load once");
      read_value(STATUS, status);
      check(status[7:4] == 4'b0000, "ERASURE_PENDING set after the load");

      // One illegal channel refuses the whole write
      write_ok(16'h800, 32'h0000_000F);
      write_ok(16'h830, 32'hFFFF_0000);
      write_ok(16'h834, 32'h0000_0001);
      fork
        write_err(COMMIT, 32'h91);
        count_loads(8, loads);
      join
      commits = loads[0] + loads[3];
      check(commits == 0 && vif.erasure_mask[0] == '0, "partial commit of a refused write");
      write_ok(16'h834, 32'h0);
      write_ok(16'h830, 32'h0000_FF00);
      fork
        write_ok(COMMIT, 32'h90);
        count_loads(8, loads);
      join
      check(loads[0] == 1 && loads[3] == 1 && loads[1] == 0 && loads[2] == 0, $sformatf(
            "loads after commit of channels 0 and 3: %p", loads));
      check(vif.erasure_mask[0] == 72'hF && vif.erasure_mask[3] == 72'hFF00, "masks 0 and 3");

      // Restore
      for (int c = 0; c < 4; c++) begin
        for (int w = 0; w < 3; w++) write_ok(16'h800 + addr_t'(16 * c + 4 * w), 32'h0);
      end
      write_ok(COMMIT, 32'hF0);
      cycles(2);
      for (int c = 0; c < 4; c++) check(vif.erasure_mask[c] == '0, "mask after restore");
    endtask

    // ---- Events, counters and interrupts ------------------------------------

    task automatic pulse_evt(int channel, stk_ecc_class_e ecc_class, bit missing = 0);
      @(negedge vif.clk_i);
      vif.ecc_evt[channel].valid <= 1'b1;
      vif.ecc_evt[channel].status.ecc_class <= ecc_class;
      vif.ecc_evt[channel].status.errors <= 4'd3;
      vif.ecc_evt[channel].missing <= missing;
      @(negedge vif.clk_i);
      vif.ecc_evt[channel] <= '0;
    endtask

    task automatic test_events();
      data_t value;

      pulse_evt(2, ECC_UNCORRECTABLE);
      cycles(1);
      check(!vif.irq, "irq_o with IRQ_ENABLE clear");
      read_expect(IRQ_STATUS, 32'h1, "UNCORRECTABLE event");
      read_expect(16'h8A4, 32'd1, "CNT_UNCORRECTABLE[2]");
      write_ok(IRQ_ENABLE, 32'h1);
      @(negedge vif.clk_i);
      check(vif.irq, "irq_o low with an enabled status bit");
      write_ok(IRQ_STATUS, 32'hFFFF_FFFE);
      read_expect(IRQ_STATUS, 32'h1, "W1C of other bits");
      write_ok(IRQ_STATUS, 32'h1);
      @(negedge vif.clk_i);
      check(!vif.irq, "irq_o after W1C");
      read_expect(IRQ_STATUS, 32'h0, "after W1C");

      pulse_evt(0, ECC_POISON);
      pulse_evt(0, ECC_POISON);
      pulse_evt(3, ECC_CORRECTED);
      pulse_evt(3, ECC_CLEAN);
      pulse_evt(1, ECC_POISON, 1'b1);
      cycles(1);
      read_expect(IRQ_STATUS, 32'h2, "POISON event");
      check(!vif.irq, "irq_o for a disabled bit");
      read_expect(16'h888, 32'd2, "CNT_POISON[0]");
      read_expect(16'h8B0, 32'd1, "CNT_CORRECTED[3]");
      read_expect(16'h898, 32'd0, "CNT_POISON[1] after a missing line");
      read_expect(16'h880, 32'd0, "CNT_CORRECTED[0]");

      // PHY errors
      @(negedge vif.clk_i);
      vif.phy_missing[1]  <= 1'b1;
      vif.phy_spurious[1] <= 1'b1;
      @(negedge vif.clk_i);
      vif.phy_missing[1]  <= 1'b0;
      vif.phy_spurious[1] <= 1'b0;
      vif.phy_spurious[3] <= 1'b1;
      @(negedge vif.clk_i);
      vif.phy_spurious[3] <= 1'b0;
      read_expect(PHY_ERROR, 32'h0000_00A2, "PHY_ERROR bits");
      read_expect(16'h89C, 32'd2, "CNT_PHY_ERROR[1]");
      read_expect(16'h8BC, 32'd1, "CNT_PHY_ERROR[3]");
      read_expect(IRQ_STATUS, 32'h12, "PHY_ERROR interrupt");
      write_ok(PHY_ERROR, 32'h2);
      read_expect(PHY_ERROR, 32'h0000_00A0, "PHY_ERROR after W1C of one bit");

      // Init failure and a full erasure mask are taken on their rising edge
      vif.init_fail <= 1'b1;
      vif.erasure_full[2] <= 1'b1;
      cycles(2);
      read_value(STATUS, value);
      check(value[2] && value[10] && value[11:8] == 4'b0100, "STATUS INIT_FAIL, ERASURE_FULL");
      read_expect(IRQ_STATUS, 32'h72, "INIT_FAIL and ERASURE_FULL interrupts");
      write_ok(IRQ_ENABLE, 32'h20);
      @(negedge vif.clk_i);
      check(vif.irq, "irq_o for INIT_FAIL");
      write_ok(IRQ_STATUS, 32'h60);
      read_expect(IRQ_STATUS, 32'h12, "level inputs do not set the bits again");
      check(!vif.irq, "irq_o after INIT_FAIL cleared");
      vif.init_fail <= 1'b0;
      vif.erasure_full[2] <= 1'b0;

      // A clear and an event in the same cycle keep the bit
      fork
        write_ok(IRQ_STATUS, 32'h1);
        begin
          do @(negedge vif.clk_i); while (!(vif.apb_req.psel && vif.apb_req.penable));
          vif.ecc_evt[0].valid <= 1'b1;
          vif.ecc_evt[0].status.ecc_class <= ECC_UNCORRECTABLE;
          @(negedge vif.clk_i);
          vif.ecc_evt[0] <= '0;
        end
      join
      read_expect(IRQ_STATUS, 32'h13, "event in the cycle of its clear");

      // A write clears a counter, and an event in the same cycle counts
      write_ok(16'h888, 32'hFFFF_FFFF);
      read_expect(16'h888, 32'd0, "CNT_POISON[0] after a write");
      fork
        write_ok(16'h8B0, 32'h0);
        begin
          do @(negedge vif.clk_i); while (!(vif.apb_req.psel && vif.apb_req.penable));
          vif.ecc_evt[3].valid <= 1'b1;
          vif.ecc_evt[3].status.ecc_class <= ECC_CORRECTED;
          @(negedge vif.clk_i);
          vif.ecc_evt[3] <= '0;
        end
      join
      read_expect(16'h8B0, 32'd1, "counter cleared in the cycle of an event");

      // Clean up
      write_ok(IRQ_STATUS, 32'hFFFF_FFFF);
      write_ok(IRQ_ENABLE, 32'h0);
      write_ok(PHY_ERROR, 32'hFFFF_FFFF);
      for (int c = 0; c < 4; c++) begin
        for (int k = 0; k < 4; k++) write_ok(16'h880 + addr_t'(16 * c + 4 * k), 32'h0);
      end
      read_all("after event test", 0);
    endtask

    // ---- APB timing ---------------------------------------------------------
    // Read data is registered in the setup phase and a write takes effect at
    // the end of its access phase. Every burst below runs its transfers with
    // no idle cycle between them.

    // Waits for the setup phase of a transfer to addr, at the falling edge
    task automatic wait_setup(addr_t addr);
      do
        @(negedge vif.clk_i);
      while (!(vif.apb_req.psel && !vif.apb_req.penable && vif.apb_req.paddr == addr));
    endtask

    task automatic timing_write_read();
      vif.idle <= 1'b1;
      foreach (table_.entries[i]) begin
        reg_entry entry = table_.entries[i];
        addr_t    addr = entry.address(0);
        string    what = $sformatf("%s written and read back to back", entry.name);
        int       last;
        if (entry.access == "RO") continue;
        burst_q.delete();
        queue_transfer(1, addr, entry.legal);
        queue_transfer(0, addr);
        foreach (entry.illegal[n]) begin
          queue_transfer(1, addr, entry.illegal[n]);
          queue_transfer(0, addr);
        end
        queue_transfer(1, addr, entry.reset);
        queue_transfer(0, addr);
        run_burst(what);
        expect_burst_error(0, 0, what);
        expect_burst_read(1, entry.readback, {what, ", legal value"});
        foreach (entry.illegal[n]) begin
          expect_burst_error(2 + 2 * n, 1, {what, ", illegal value"});
          expect_burst_read(3 + 2 * n, entry.readback, {what, ", after an illegal value"});
        end
        last = burst_q.size() - 1;
        expect_burst_error(last - 1, 0, what);
        expect_burst_read(last, entry.reset, {what, ", reset value"});
        expected[addr] = entry.reset;
      end
      vif.idle <= 1'b0;
    endtask

    task automatic timing_read_all();
      addr_t addresses[$];
      foreach (table_.entries[i]) begin
        for (int unsigned k = 0; k < table_.entries[i].count; k++) begin
          addresses.push_back(table_.entries[i].address(k));
        end
      end
      for (int pass = 0; pass < 2; pass++) begin
        burst_q.delete();
        foreach (addresses[i]) begin
          queue_transfer(0, pass == 0 ? addresses[i] : addresses[addresses.size()-1-i]);
        end
        run_burst("back-to-back reads");
        foreach (burst_q[i]) begin
          expect_burst_read(i, expected[burst_q[i].addr], $sformatf(
                            "back-to-back reads, pass %0d", pass));
        end
      end
    endtask

    // STATUS.IDLE takes one value in the setup phase and another in the access
    // phase. The read returns the first, the next read the second.
    task automatic timing_status(bit setup_idle);
      string what = $sformatf(
          "STATUS with IDLE %0d in setup, %0d in access", setup_idle, !setup_idle
      );
      burst_q.delete();
      queue_transfer(0, STATUS);
      queue_transfer(0, STATUS);
      fork
        run_burst(what);
        begin
          wait_setup(STATUS);
          vif.idle <= setup_idle;
          @(posedge vif.clk_i);
          vif.idle <= !setup_idle;
        end
      join
      expect_burst_read(0, expected[STATUS] | (data_t'(setup_idle) << 13), what);
      expect_burst_read(1, expected[STATUS] | (data_t'(!setup_idle) << 13), what);
      vif.idle <= 1'b0;
    endtask

    // A corrected line in the setup and in the access phase of a counter read,
    // and an uncorrectable line in the access phase of an IRQ_STATUS read
    task automatic timing_events();
      string what = "CNT_CORRECTED[1] with events in setup and access";
      burst_q.delete();
      queue_transfer(0, 16'h890);
      queue_transfer(0, 16'h890);
      fork
        run_burst(what);
        begin
          wait_setup(16'h890);
          vif.ecc_evt[1].valid <= 1'b1;
          vif.ecc_evt[1].status.ecc_class <= ECC_CORRECTED;
          @(negedge vif.clk_i);
          @(negedge vif.clk_i);
          vif.ecc_evt[1] <= '0;
        end
      join
      expect_burst_read(0, expected[16'h890], what);
      expect_burst_read(1, expected[16'h890] + 2, what);

      what = "IRQ_STATUS with an event in the access phase";
      burst_q.delete();
      queue_transfer(0, IRQ_STATUS);
      queue_transfer(0, IRQ_STATUS);
      queue_transfer(1, IRQ_STATUS, 32'h1);
      queue_transfer(0, IRQ_STATUS);
      fork
        run_burst(what);
        begin
          wait_setup(IRQ_STATUS);
          @(posedge vif.clk_i);
          vif.ecc_evt[0].valid <= 1'b1;
          vif.ecc_evt[0].status.ecc_class <= ECC_UNCORRECTABLE;
          @(posedge vif.clk_i);
          vif.ecc_evt[0] <= '0;
        end
      join
      expect_burst_read(0, expected[IRQ_STATUS], what);
      expect_burst_read(1, expected[IRQ_STATUS] | 32'h1, what);
      expect_burst_error(2, 0, what);
      expect_burst_read(3, expected[IRQ_STATUS], what);

      write_ok(16'h890, 32'h0);
      write_ok(16'h884, 32'h0);
      check_counters_zero();
    endtask

    task automatic check_counters_zero();
      read_expect(16'h880, 32'h0, "CNT_CORRECTED[0] after the timing test");
      read_expect(16'h884, 32'h0, "CNT_UNCORRECTABLE[0] after the timing test");
      read_expect(16'h890, 32'h0, "CNT_CORRECTED[1] after the timing test");
    endtask

    // Snapshots read right after the CNT_CTRL write, under traffic
    task automatic timing_tenant_counters();
      traffic_on = 1;
      fork
        drive_random_traffic(60);
      join_none
      for (int round = 0; round < 2; round++) begin
        string what;
        int    tenant;
        what   = $sformatf("snapshot round %0d read back to back", round);
        tenant = 1 + 3 * round;
        burst_q.delete();
        queue_transfer(1, CNT_CTRL, round == 0 ? 32'h1 : 32'h3);
        for (int w = 0; w < 4; w++) queue_transfer(0, LINES + addr_t'(16 * tenant + 4 * w));
        for (int b = 0; b < 4; b++) queue_transfer(0, HIST + addr_t'(64 * tenant + 4 * b));
        cycles(20);
        run_burst(what);
        expect_burst_error(0, 0, what);
        expect_burst_read(1, data_t'(counters.rd_snap[tenant]), what);
        expect_burst_read(2, data_t'(counters.rd_snap[tenant] >> 32), what);
        expect_burst_read(3, data_t'(counters.wr_snap[tenant]), what);
        expect_burst_read(4, data_t'(counters.wr_snap[tenant] >> 32), what);
        for (int b = 0; b < 4; b++) begin
          expect_burst_read(5 + b, data_t'(counters.hist_snap[tenant][b]), what);
        end
      end
      traffic_on = 0;
      cycles(4);
      write_ok(CNT_CTRL, 32'h1);
      check_counters("after the back-to-back snapshot reads");
      write_ok(CNT_CTRL, 32'h3);
      write_ok(CNT_CTRL, 32'h3);
      check_counters("after the back-to-back snapshot clean-up");
    endtask

    // Unmapped reads and refused writes in a burst, and a map write whose
    // idle condition changes between the two phases
    task automatic timing_errors();
      string what = "errors back to back";
      burst_q.delete();
      queue_transfer(0, 16'h020);
      queue_transfer(0, 16'h000);
      queue_transfer(1, 16'h110, 32'h0);
      queue_transfer(0, 16'h110);
      queue_transfer(1, 16'h1000, 32'h1);
      queue_transfer(0, 16'h001);
      queue_transfer(1, STATUS, 32'h1);
      queue_transfer(0, 16'h79C);
      queue_transfer(1, 16'h110, 32'd66);
      queue_transfer(0, 16'h110);
      queue_transfer(1, 16'h110, expected[16'h110]);
      run_burst(what);
      expect_burst_error(0, 1, what);
      check(burst_q[0].rdata == '0, "unmapped read of 0x020 in a burst returned data");
      expect_burst_read(1, 32'h5354_4B01, what);
      expect_burst_error(2, 1, what);
      expect_burst_read(3, expected[16'h110], what);
      expect_burst_error(4, 1, what);
      expect_burst_error(5, 1, what);
      check(burst_q[5].rdata == '0, "unaligned read of 0x001 in a burst returned data");
      expect_burst_error(6, 1, what);
      expect_burst_error(7, 1, what);
      expect_burst_error(8, 0, what);
      expect_burst_read(9, 32'd66, what);
      expect_burst_error(10, 0, what);

      // Idle in the access phase decides a map write
      for (int setup_idle = 0; setup_idle < 2; setup_idle++) begin
        what = $sformatf("MAP_CTRL write with IDLE %0d in setup, %0d in access", setup_idle,
                         !setup_idle);
        burst_q.delete();
        queue_transfer(1, 16'h310, 32'h1);
        queue_transfer(0, 16'h310);
        fork
          run_burst(what);
          begin
            wait_setup(16'h310);
            vif.idle <= 1'(setup_idle);
            @(posedge vif.clk_i);
            vif.idle <= !1'(setup_idle);
          end
        join
        expect_burst_error(0, setup_idle == 1, what);
        expect_burst_read(1, (setup_idle == 1) ? 32'h0 : 32'h1, what);
        vif.idle <= 1'b1;
        write_ok(16'h310, 32'h0);
        vif.idle <= 1'b0;
      end
      cycles(4);
    endtask

    // Pops read back to back against a model of the log
    task automatic timing_error_log();
      string           what;
      stk_elog_entry_t entry;
      data_t           addresses[3];
      data_t           infos    [3];
      what = "error log popped and read back to back";
      for (int i = 0; i < 3; i++) begin
        entry = '0;
        entry.channel = 2'(i + 1);
        entry.loc.row = 15'(16'h1234 * (i + 1));
        entry.loc.column = 4'(i + 5);
        entry.ecc_class = (i == 1) ? ECC_POISON : ECC_CORRECTED;
        entry.errors = 4'(i + 2);
        log_entries.push_back(entry);
        addresses[i] = elog_addr_of(entry);
        infos[i] = elog_info_of(entry);
      end
      log_pops = 0;
      log_model_on = 1;
      cycles(2);

      burst_q.delete();
      queue_transfer(0, 16'h940);
      queue_transfer(0, 16'h944);
      queue_transfer(1, 16'h94C, 32'h1);
      queue_transfer(0, 16'h940);
      queue_transfer(0, 16'h944);
      queue_transfer(0, 16'h948);
      queue_transfer(1, 16'h94C, 32'h1);
      queue_transfer(1, 16'h94C, 32'h1);
      queue_transfer(0, 16'h940);
      queue_transfer(1, 16'h94C, 32'h1);
      queue_transfer(0, 16'h940);
      queue_transfer(0, 16'h944);
      run_burst(what);
      expect_burst_read(0, 32'h0000_0103, what);
      expect_burst_read(1, addresses[0], what);
      expect_burst_error(2, 0, what);
      expect_burst_read(3, 32'h0000_0102, what);
      expect_burst_read(4, addresses[1], what);
      expect_burst_read(5, infos[1], what);
      expect_burst_read(8, 32'h0, what);
      expect_burst_read(10, 32'h0, what);
      expect_burst_read(11, 32'h0, what);
      check(log_pops == 3, $sformatf("%s: %0d pops, expected 3", what, log_pops));

      // An entry that arrives between the phases of a pop of the empty log stays
      what = "pop of a log that fills in the access phase";
      burst_q.delete();
      queue_transfer(1, 16'h94C, 32'h1);
      queue_transfer(0, 16'h940);
      queue_transfer(0, 16'h944);
      fork
        run_burst(what);
        begin
          wait_setup(16'h94C);
          log_entries.push_back(entry);
        end
      join
      expect_burst_read(1, 32'h0000_0101, what);
      expect_burst_read(2, addresses[2], what);
      check(log_pops == 3, $sformatf("%s: %0d pops, expected 3", what, log_pops));
      log_entries.delete();
      cycles(2);
      log_model_on = 0;
      vif.elog_count <= '0;
      vif.elog_head  <= '0;

      // Drops cleared by a write and read right after it
      vif.elog_drops <= 32'd19;
      burst_q.delete();
      queue_transfer(0, 16'h950);
      queue_transfer(1, 16'h950, 32'h0);
      queue_transfer(0, 16'h950);
      run_burst("ELOG_DROPS cleared and read back to back");
      expect_burst_read(0, 32'd19, "ELOG_DROPS before the clear");
      expect_burst_read(2, 32'd0, "ELOG_DROPS right after the clear");
    endtask

    // STATUS.INIT_BUSY right after INIT_START, with stk_init busy from the
    // cycle after the start pulse
    task automatic timing_init_start();
      string what = "STATUS read back to back after INIT_START";
      burst_q.delete();
      queue_transfer(1, CTRL, 32'h1);
      queue_transfer(0, STATUS);
      queue_transfer(0, STATUS);
      fork
        run_burst(what);
        begin
          do @(posedge vif.clk_i); while (!vif.init_start);
          vif.init_busy <= 1'b1;
        end
      join
      expect_burst_error(0, 0, what);
      expect_burst_read(1, expected[STATUS] | 32'h2, what);
      expect_burst_read(2, expected[STATUS] | 32'h2, what);
      vif.init_busy <= 1'b0;
      cycles(2);
    endtask

    task automatic test_apb_timing();
      timing_write_read();
      timing_read_all();
      timing_status(1);
      timing_status(0);
      timing_events();
      timing_tenant_counters();
      timing_errors();
      timing_error_log();
      timing_init_start();
      read_all("after the APB timing test", 0);
    endtask

    // ---- Init start ---------------------------------------------------------

    task automatic count_starts(int unsigned window, output int unsigned starts);
      starts = 0;
      repeat (window) begin
        @(negedge vif.clk_i);
        starts += vif.init_start;
      end
    endtask

    task automatic test_init_start();
      int unsigned starts;
      fork
        write_ok(CTRL, 32'h1);
        count_starts(6, starts);
      join
      check(starts == 1, $sformatf("%0d init start pulses, expected 1", starts));
      read_expect(CTRL, 32'h0, "CTRL reads 0");
      vif.init_busy <= 1'b1;
      fork
        write_ok(CTRL, 32'h1);
        count_starts(6, starts);
      join
      check(starts == 0, "init start while init is busy");
      vif.init_busy <= 1'b0;
      vif.init_done <= 1'b1;
      fork
        write_ok(CTRL, 32'h1);
        count_starts(6, starts);
      join
      check(starts == 0, "init start after init is done");
      vif.init_done <= 1'b0;
    endtask

    // ---- Map conflict -------------------------------------------------------

    task automatic set_tenant(int t, longint unsigned base_line, tenant_t cfg);
      addr_t base = 16'h400 + addr_t'(32 * t);
      write_ok(base + 8, 32'h0);
      write_ok(base + 0, data_t'(base_line << 6));
      write_ok(base + 4, data_t'(base_line >> 26));
      write_ok(base + 8, data_t'(cfg.win_log2));
      write_ok(base + 12,
               data_t'(cfg.channel_mask | (cfg.channel_value << 4) |
                                  (cfg.bank_mask << 8) | (cfg.bank_value << 12)));
      write_ok(base + 16, data_t'(cfg.row_base));
      write_ok(base + 20, data_t'(cfg.enable));
    endtask

    // The conflict is recomputed within three cycles of a map write
    task automatic expect_conflict(bit value, string what);
      data_t status;
      cycles(3);
      @(negedge vif.clk_i);
      check(vif.map_conflict == value, $sformatf(
            "map_conflict_o %0d, expected %0d (%s)", vif.map_conflict, value, what));
      read_value(STATUS, status);
      check(status[12] == value, $sformatf(
            "STATUS.MAP_CONFLICT %0d, expected %0d (%s)", status[12], value, what));
    endtask

    task automatic test_conflict_directed();
      tenant_t a;
      tenant_t b;
      tenant_t c;
      tenant_t d;
      int unsigned settle_high;
      vif.idle <= 1'b1;
      expect_conflict(0, "reset");

      // Select collisions
      write_ok(16'h304, 32'h33);
      expect_conflict(1, "two channel selects equal");
      write_ok(16'h304, 32'h43);
      expect_conflict(1, "channel select equal to a column select");
      write_ok(16'h304, 32'h54);
      expect_conflict(0, "selects restored");
      write_ok(16'h30C, 32'h90);
      expect_conflict(1, "bank select equal to a column select");
      write_ok(16'h30C, 32'h98);
      write_ok(16'h300, 32'hF210);
      expect_conflict(0, "column select moved to an unused bit");
      write_ok(16'h300, 32'h3210);

      // Tenant A on lines 0 to 2^20-1 in banks 0 to 3, tenant B on lines 2^20
      // to 2^21-1 on all banks, both from row 0
      a = '{
          enable: 1,
          win_log2: 20,
          channel_mask: 0,
          channel_value: 0,
          bank_mask: 4'hC,
          bank_value: 0,
          row_base: 0
      };
      b = '{
          enable: 1,
          win_log2: 20,
          channel_mask: 0,
          channel_value: 0,
          bank_mask: 0,
          bank_value: 0,
          row_base: 0
      };
      set_tenant(0, 0, a);
      expect_conflict(0, "tenant A alone");
      set_tenant(1, 64'd1 << 20, b);
      expect_conflict(1, "A and B overlap in banks 0 to 3");
      write_ok(16'h430, 32'd4096);
      expect_conflict(0, "B's row base past A's 4096 rows");
      write_ok(16'h430, 32'd4095);
      expect_conflict(1, "B's first row on A's last row");
      write_ok(16'h430, 32'd0);
      write_ok(16'h410, 32'd1024);
      expect_conflict(0, "A above B's 1024 rows");
      write_ok(16'h410, 32'd1023);
      expect_conflict(1, "A on B's last row");
      write_ok(16'h434, 32'd0);
      expect_conflict(0, "B disabled");
      write_ok(16'h434, 32'd1);
      expect_conflict(1, "B enabled again");

      // Channel confinement
      write_ok(16'h40C, 32'h0000_0C03);
      write_ok(16'h42C, 32'h0000_0013);
      expect_conflict(0, "A on channel 0, B on channel 1");
      write_ok(16'h40C, 32'h0000_0C01);
      write_ok(16'h42C, 32'h0000_0022);
      expect_conflict(1, "A on channels 0 and 2, B on channels 2 and 3");
      write_ok(16'h42C, 32'h0000_C000 | 32'h0F00 | 32'h22);
      expect_conflict(0, "B on bank 12 only");
      write_ok(16'h414, 32'd0);
      write_ok(16'h434, 32'd0);
      expect_conflict(0, "both disabled");

      // Row range overflow
      c = '{
          enable: 1,
          win_log2: 25,
          channel_mask: 0,
          channel_value: 0,
          bank_mask: 0,
          bank_value: 0,
          row_base: 0
      };
      set_tenant(2, 0, c);
      expect_conflict(0, "32768 rows from row 0");
      write_ok(16'h450, 32'd1);
      expect_conflict(1, "32768 rows from row 1");
      write_ok(16'h454, 32'd0);
      expect_conflict(0, "overflowing tenant disabled");
      write_ok(16'h448, 32'd4);
      write_ok(16'h450, 32'h7FFF);
      write_ok(16'h454, 32'd1);
      expect_conflict(0, "one row at row 32767");

      // Column selects above WIN_LOG2 leave their offset bits in the row, so
      // a 2^12-line window spans 64 rows, not 4.
      write_ok(16'h454, 32'd0);
      write_ok(16'h300, 32'hFEDC);
      write_ok(16'h448, 32'd12);
      write_ok(16'h450, 32'd0);
      write_ok(16'h454, 32'd1);
      d = c;
      d.win_log2 = 12;
      d.row_base = 60;
      set_tenant(3, 64'd1 << 12, d);
      expect_conflict(1, "second window on rows 60 to 123 meets rows 0 to 63");
      write_ok(16'h470, 32'd64);
      expect_conflict(0, "second window from row 64");
      write_ok(16'h454, 32'd0);
      write_ok(16'h474, 32'd0);
      write_ok(16'h460, 32'd0);
      write_ok(16'h468, 32'd0);
      write_ok(16'h470, 32'd0);
      write_ok(16'h300, 32'h3210);

      // Held asserted while the check settles
      write_ok(16'h450, 32'd0);
      settle_high = 0;
      fork
        write_ok(16'h448, 32'd0);
        begin
          do @(negedge vif.clk_i); while (!(vif.apb_req.psel && vif.apb_req.penable));
          repeat (2) begin
            @(negedge vif.clk_i);
            settle_high += vif.map_conflict;
          end
        end
      join
      check(settle_high == 2, "map_conflict_o not held in the two cycles after a map write");
      write_ok(16'h454, 32'd0);

      for (int t = 0; t < 3; t++) begin
        for (int r = 0; r < 6; r++) write_ok(16'h400 + addr_t'(32 * t + 4 * r), 32'h0);
      end
      expect_conflict(0, "tenants cleared");
      vif.idle <= 1'b0;
      read_all("after directed conflict test", 1);
    endtask

    task automatic test_conflict_random(int unsigned rounds);
      int unsigned selects  [         10];
      tenant_t     tenants  [NUM_TENANTS];
      int unsigned hits = 0;
      vif.idle <= 1'b1;
      for (int unsigned round = 0; round < rounds; round++) begin
        bit model;
        // Selects: a permutation of 0 to 15, with an occasional collision
        int unsigned pool[16];
        foreach (pool[i]) pool[i] = i;
        for (int i = 15; i > 0; i--) begin
          int j = $urandom_range(i, 0);
          int unsigned swap = pool[i];
          pool[i] = pool[j];
          pool[j] = swap;
        end
        foreach (selects[i]) selects[i] = pool[i];
        if ($urandom_range(9, 0) == 0) selects[$urandom_range(9, 1)] = selects[0];
        write_ok(16'h300,
                 data_t'(selects[0] | selects[1] << 4 | selects[2] << 8 | selects[3] << 12));
        write_ok(16'h304, data_t'(selects[4] | selects[5] << 4));
        write_ok(16'h308, data_t'(selects[6] | selects[7] << 4));
        write_ok(16'h30C, data_t'(selects[8] | selects[9] << 4));
        foreach (tenants[t]) begin
          tenants[t].enable = ($urandom_range(1, 0) != 0);
          tenants[t].win_log2 = $urandom_range(22, 0);
          tenants[t].channel_mask = $urandom_range(3, 0);
          tenants[t].channel_value = $urandom_range(3, 0);
          tenants[t].bank_mask = ($urandom_range(1, 0) != 0) ? 4'hF : $urandom_range(15, 0);
          tenants[t].bank_value = $urandom_range(15, 0);
          tenants[t].row_base = ($urandom_range(1, 0) != 0) ? 4096 * $urandom_range(7, 0) :
              $urandom_range(32767, 0);
          set_tenant(t, 0, tenants[t]);
        end
        model = conflict_model::conflict(selects, tenants);
        hits += model;
        expect_conflict(model, $sformatf("random round %0d", round));
      end
      $display("random conflict rounds: %0d of %0d with a conflict", hits, rounds);
      check(hits > rounds / 10 && hits < rounds - rounds / 10, $sformatf(
            "random conflict rounds poorly mixed: %0d of %0d", hits, rounds));
      write_ok(16'h300, 32'h3210);
      write_ok(16'h304, 32'h54);
      write_ok(16'h308, 32'h76);
      write_ok(16'h30C, 32'h98);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        for (int r = 0; r < 6; r++) write_ok(16'h400 + addr_t'(32 * t + 4 * r), 32'h0);
      end
      expect_conflict(0, "after random rounds");
      vif.idle <= 1'b0;
    endtask

    // ---- Reset in mid-traffic -----------------------------------------------

    task automatic test_reset_mid_traffic(bit first_access_write, addr_t first_read = 16'h000);
      data_t data;
      bit    err;
      bit    ready;

      // Leave state behind that reset must clear
      vif.idle <= 1'b1;
      write_ok(16'h700, 32'd77);
      write_ok(COMMIT, 32'h2);
      write_ok(16'h110, 32'd33);
      write_ok(IRQ_ENABLE, 32'h73);
      write_ok(16'h804, 32'h3);
      write_ok(COMMIT, 32'h10);
      write_ok(16'h304, 32'h44);
      pulse_evt(1, ECC_CORRECTED);
      vif.erasure_busy <= 4'b0010;

      // Reset lands in the access phase of a write
      fork
        apb.transfer(1'b1, 16'h118, 32'd55, data, err, ready);
        begin
          do @(negedge vif.clk_i); while (!(vif.apb_req.psel && vif.apb_req.penable));
          #1;
          vif.rst_ni <= 1'b0;
        end
      join
      drive_inputs_low();
      cycles(3);
      check(!vif.apb_rsp.pready, "PREADY high in reset");
      check(
          !vif.timing_commit && !vif.init_start && vif.erasure_load == '0 && !vif.irq &&
                !vif.map_conflict,
          "control output asserted in reset");

      // Setup phase in reset, access phase in the first cycle after it
      @(posedge vif.clk_i);
      vif.apb_req.psel    <= 1'b1;
      vif.apb_req.penable <= 1'b0;
      vif.apb_req.pwrite  <= first_access_write;
      vif.apb_req.paddr   <= first_access_write ? IRQ_ENABLE : first_read;
      vif.apb_req.pwdata  <= 32'h11;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      vif.rst_ni          <= 1'b1;
      @(negedge vif.clk_i);
      check(vif.apb_rsp.pready && !vif.apb_rsp.pslverr, "first access after reset not completed");
      reset_expected();
      if (!first_access_write) begin
        check(vif.apb_rsp.prdata == expected[first_read], $sformatf(
              "read of 0x%03h in the first cycle after reset: 0x%08h, expected 0x%08h",
              first_read,
              vif.apb_rsp.prdata,
              expected[first_read]
              ));
      end
      @(posedge vif.clk_i);
      apb.idle_bus();
      if (first_access_write) expected[IRQ_ENABLE] = 32'h11;

      check(vif.timing_shadow == stk_pkg::STK_TIMING_REF, "timing output after reset");
      for (int t = 0; t < NUM_TENANTS; t++) begin
        check(vif.qos_cfg.quantum[t] == 8'd1, "quantum after reset");
      end
      for (int c = 0; c < 4; c++) check(vif.erasure_mask[c] == '0, "erasure mask after reset");
      check(vif.map_conflict == 1'b0, "map conflict after reset");
      read_all("after reset in mid-traffic", 0);
      if (first_access_write) write_ok(IRQ_ENABLE, 32'h0);
      expected[IRQ_ENABLE] = 32'h0;
    endtask

    // ---- Sequence -------------------------------------------------------------

    task automatic run(string table_path);
      if (!table_.load(table_path)) begin
        errors++;
        return;
      end
      if (vif.NUM_PORTS != 4) begin
        reg_entry config_entry = table_.find("CONFIG");
        reg_entry port_entry = table_.find("PORT_CFG");
        config_entry.reset    = data_t'(vif.NUM_PORTS | vif.NUM_CH << 4 | NUM_TENANTS << 8);
        config_entry.readback = config_entry.reset;
        port_entry.count      = vif.NUM_PORTS;
      end
      fork
        monitor();
        elog_drops_model();
        elog_model();
      join_none
      reset_dut();
      test_header();
      test_reset_values();
      test_access_types();
      test_static_and_map_locks();
      test_unmapped();
      test_window_alignment();
      test_outputs();
      test_timing_commit();
      test_refresh_rule();
      test_qos_commit();
      test_starve_cap();
      test_qos_admission();
      test_qos_full();
      test_erasure();
      test_erasure_record();
      test_power_scrub();
      test_elog_poison();
      test_counters_directed();
      test_counters_random(400);
      test_events();
      test_apb_timing();
      test_init_start();
      test_conflict_directed();
      test_conflict_random(150);
      test_reset_mid_traffic(0);
      test_reset_mid_traffic(0, HIST_EDGE);
      test_reset_mid_traffic(1);
    endtask
  endclass

endpackage
