// ============================================================================
// tb_regs_pkg.sv
// APB driver, register table and stk_regs checks
// ============================================================================

package tb_regs_pkg;

  import stk_pkg::*;

  typedef logic [APB_ADDR_W-1:0] addr_t;
  typedef logic [APB_DATA_W-1:0] data_t;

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
          if (share && tenants[a].row_base < tenants[b].row_base + rows(tenants[b], selects) && tenants[b].row_base < tenants[a].row_base + rows(tenants[a], selects))
            return 1;
        end
      end
      return 0;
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
    localparam addr_t IRQ_STATUS = 16'h014;
    localparam addr_t IRQ_ENABLE = 16'h018;
    localparam addr_t PHY_ERROR = 16'h01C;
    localparam addr_t COMMIT = 16'h00C;
    localparam addr_t CTRL = 16'h008;

    function new(virtual stk_regs_if vif);
      this.vif = vif;
      apb      = new(vif);
      table_   = new();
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

    function void reset_expected();
      foreach (table_.entries[i]) begin
        for (int unsigned k = 0; k < table_.entries[i].count; k++) begin
          expected[table_.entries[i].address(k)] = table_.entries[i].reset;
        end
      end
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
        reg_entry    entry = table_.entries[i];
        int          found = stk_header_lookup(entry.name, offset, stride, reset);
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

    task automatic test_reset_mid_traffic(bit first_access_write);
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
      vif.apb_req.paddr   <= first_access_write ? IRQ_ENABLE : 16'h000;
      vif.apb_req.pwdata  <= 32'h11;
      @(posedge vif.clk_i);
      vif.apb_req.penable <= 1'b1;
      vif.rst_ni          <= 1'b1;
      @(negedge vif.clk_i);
      check(vif.apb_rsp.pready && !vif.apb_rsp.pslverr, "first access after reset not completed");
      if (!first_access_write) begin
        check(vif.apb_rsp.prdata == 32'h5354_4B01, "ID in the first cycle after reset");
      end
      @(posedge vif.clk_i);
      apb.idle_bus();
      reset_expected();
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
      reset_dut();
      test_header();
      test_reset_values();
      test_access_types();
      test_static_and_map_locks();
      test_unmapped();
      test_window_alignment();
      test_outputs();
      test_timing_commit();
      test_qos_commit();
      test_erasure();
      test_events();
      test_init_start();
      test_conflict_directed();
      test_conflict_random(150);
      test_reset_mid_traffic(0);
      test_reset_mid_traffic(1);
    endtask
  endclass

endpackage
