// ============================================================================
// tb_qos_pkg.sv
// Admission reference model, traffic and checks
// ============================================================================

// Messages are formatted only when a check fails
`define QOS_CHECK(condition, message) \
  begin \
    checks++; \
    if (!(condition)) fail(message); \
  end

package tb_qos_pkg;

  import stk_pkg::*;

  localparam int unsigned NUM_PORTS = `TB_QOS_PORTS;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned NUM_TEN = NUM_TENANTS;
  localparam int unsigned NUM_HEADS = NUM_PORTS * NUM_TEN;
  localparam int unsigned SCRUB = NUM_HEADS;
  localparam int unsigned NUM_REQ = NUM_HEADS + 1;
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int LINE = 256;
  localparam int LEVEL_FLOOR = -int'(NUM_CHANNELS) * LINE;
  localparam int unsigned WAIT_MAX = 65535;

  // ==========================================================================
  // Reference model of the admission rule (doc/qos.rst, section 3)
  // ==========================================================================
  // Requester h is tenant h / NUM_PORTS at port h % NUM_PORTS, and requester
  // SCRUB is the scrubber. Inputs of the cycle are written into the in_*
  // members before step().

  class qos_model;
    // Shared buckets, in 1/256 line
    int          level        [     NUM_TEN];

    // Per channel
    int unsigned deficit      [NUM_CHANNELS] [  NUM_TEN];
    int unsigned tenant_next  [NUM_CHANNELS];
    int unsigned port_next    [NUM_CHANNELS] [  NUM_TEN];
    int unsigned starve_next  [NUM_CHANNELS];
    int unsigned wait_count   [NUM_CHANNELS] [  NUM_REQ];
    bit          starving     [NUM_CHANNELS] [  NUM_REQ];

    // Inputs of the cycle
    bit          in_valid     [NUM_CHANNELS] [NUM_PORTS] [NUM_TEN];
    bit          in_write     [NUM_CHANNELS] [NUM_PORTS] [NUM_TEN];
    bit          in_scrub     [NUM_CHANNELS];
    int unsigned in_count     [NUM_CHANNELS] [  NUM_TEN];
    int unsigned in_free      [NUM_CHANNELS];
    bit          in_ready     [NUM_CHANNELS];

    // Decision of the cycle, for reports
    bit          by_starvation[NUM_CHANNELS];

    function void reset();
      foreach (level[t]) level[t] = int'(STK_QOS_CFG_RESET.token_depth[t]) * LINE;
      foreach (deficit[c, t]) deficit[c][t] = 0;
      foreach (port_next[c, t]) port_next[c][t] = 0;
      foreach (tenant_next[c]) tenant_next[c] = 0;
      foreach (starve_next[c]) starve_next[c] = 0;
      foreach (wait_count[c, h]) wait_count[c][h] = 0;
      foreach (starving[c, h]) starving[c][h] = 0;
    endfunction

    function bit has_tokens(int unsigned t);
      return level[t] > 0;
    endfunction

    function bit presented(int unsigned c, int unsigned h);
      if (h == SCRUB) return in_scrub[c];
      return in_valid[c][h%NUM_PORTS][h/NUM_PORTS];
    endfunction

    // Returns the granted requester of every channel (-1 for none) and moves
    // the state across the clock edge at the end of the cycle.
    function void step(stk_qos_cfg_t cfg, output int granted[NUM_CHANNELS]);
      int charges[NUM_TEN];
      foreach (charges[t]) charges[t] = 0;

      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        bit reserve_ok;
        bit tokens            [NUM_TEN];
        bit admissible        [NUM_TEN];
        bit present           [NUM_TEN];
        bit candidate         [NUM_TEN];
        bit member            [NUM_TEN];
        bit shows_write       [NUM_TEN];
        bit any_write = 0;
        bit any_latency = 0;
        bit any_tokens = 0;
        bit any_candidate = 0;
        bit any_credit = 0;
        bit replenish;
        bit starve_path = 0;
        int winner = -1;
        int win_tenant = -1;
        int win_port = -1;

        reserve_ok = in_free[c] > cfg.lc_reserve;
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          tokens[t] = has_tokens(t);
          admissible[t] = (in_count[c][t] < cfg.entry_cap[t]) &&
              (cfg.latency_class[t] || reserve_ok) && (tokens[t] || cfg.work_conserving[t]);
          present[t] = 0;
          shows_write[t] = 0;
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            present[t] |= in_valid[c][p][t];
            shows_write[t] |= in_valid[c][p][t] && in_write[c][p][t];
          end
        end

        // 1. Starving requesters, round robin
        for (int unsigned i = 0; i < NUM_REQ; i++) begin
          int unsigned h = (starve_next[c] + i) % NUM_REQ;
          bit can_go;
          if (h == SCRUB) can_go = in_scrub[c] && reserve_ok;
          else can_go = presented(c, h) && admissible[h/NUM_PORTS];
          if (can_go && starving[c][h]) begin
            winner      = int'(h);
            starve_path = 1;
            break;
          end
        end

        // 2 to 4. Tiers, then deficit round robin in the first tier that has
        // a candidate
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          bit ready_tenant = present[t] && admissible[t];
          any_latency |= ready_tenant && tokens[t] && cfg.latency_class[t];
          any_tokens |= ready_tenant && tokens[t];
        end
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          bit ready_tenant = present[t] && admissible[t];
          if (any_latency) member[t] = admissible[t] && tokens[t] && cfg.latency_class[t];
          else if (any_tokens) member[t] = admissible[t] && tokens[t];
          else member[t] = admissible[t] && !tokens[t];
          candidate[t] = present[t] && member[t];
          any_candidate |= candidate[t];
          any_credit |= candidate[t] && (deficit[c][t] > 0);
        end
        replenish = any_candidate && !any_credit;

        // Eligible tenants that show a write head go first
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          any_write |= candidate[t] && (replenish || deficit[c][t] > 0) && shows_write[t];
        end
        if (!starve_path) begin
          for (int unsigned i = 0; i < NUM_TEN; i++) begin
            int unsigned t = (tenant_next[c] + i) % NUM_TEN;
            if (candidate[t] && (replenish || deficit[c][t] > 0) && (!any_write || shows_write[t]))
            begin
              win_tenant = int'(t);
              break;
            end
          end
          if (win_tenant >= 0) begin
            for (int unsigned i = 0; i < NUM_PORTS; i++) begin
              int unsigned p = (port_next[c][win_tenant] + i) % NUM_PORTS;
              if (in_valid[c][p][win_tenant]) begin
                win_port = int'(p);
                break;
              end
            end
            winner = win_tenant * int'(NUM_PORTS) + win_port;
          end else if (in_scrub[c] && reserve_ok) begin
            winner = int'(SCRUB);
          end
        end

        if (!in_ready[c]) winner = -1;
        granted[c]       = winner;
        by_starvation[c] = starve_path && winner >= 0;

        // Deficits. Every member of the served tier gains a quantum, shown or
        // not, while it holds less than two.
        if (replenish) begin
          for (int unsigned t = 0; t < NUM_TEN; t++) begin
            if (member[t] && deficit[c][t] < 2 * cfg.quantum[t]) deficit[c][t] += cfg.quantum[t];
          end
        end
        if (winner >= 0 && winner != int'(SCRUB)) begin
          int unsigned t = winner / NUM_PORTS;
          if (deficit[c][t] > 0) deficit[c][t]--;
          charges[t]++;
        end

        // Pointers
        if (in_ready[c]) begin
          if (starve_path) begin
            starve_next[c] = (winner + 1) % NUM_REQ;
          end else if (win_tenant >= 0) begin
            tenant_next[c] = (win_tenant + 1) % NUM_TEN;
            port_next[c][win_tenant] = (win_port + 1) % NUM_PORTS;
          end
        end

        // Wait counts
        for (int unsigned h = 0; h < NUM_REQ; h++) begin
          int unsigned held = wait_count[c][h];
          bit taken = (winner == int'(h));
          if (presented(c, h) && held < WAIT_MAX) held++;
          starving[c][h]   = (cfg.starve_cap != 0) && (held >= cfg.starve_cap) && !taken;
          wait_count[c][h] = taken ? 0 : held;
        end
      end

      // Buckets
      for (int unsigned t = 0; t < NUM_TEN; t++) begin
        int next = level[t] + int'(cfg.token_rate[t]) - LINE * charges[t];
        if (next > int'(cfg.token_depth[t]) * LINE) next = int'(cfg.token_depth[t]) * LINE;
        if (next < LEVEL_FLOOR) next = LEVEL_FLOOR;
        level[t] = next;
      end
    endfunction
  endclass

  // ==========================================================================
  // Test
  // ==========================================================================

  class qos_test;
    virtual stk_qos_if vif;
    qos_model          model;
    int unsigned       checks;
    int unsigned       errors;
    int unsigned       serial;
    stk_qos_cfg_t      cfg;

    // Port heads: lines waiting behind each head slot, and the head itself
    int unsigned       pending        [NUM_CHANNELS] [NUM_PORTS] [NUM_TEN];
    stk_chan_req_t     head           [NUM_CHANNELS] [NUM_PORTS] [NUM_TEN];
    int unsigned       scrub_left     [NUM_CHANNELS];
    stk_chan_req_t     scrub_head     [NUM_CHANNELS];
    int unsigned       hide_percent;
    bit                rotate_writes;
    bit                write_shown    [NUM_CHANNELS] [NUM_PORTS] [NUM_TEN];
    int unsigned       write_next     [   NUM_PORTS];

    // Channel queues: tenant of every entry, -1 for a scrub
    int                entries        [NUM_CHANNELS] [        $];
    int unsigned       queued         [NUM_CHANNELS] [  NUM_TEN];
    int unsigned       retire_percent;
    int unsigned       ready_percent;

    // Measurements
    longint unsigned   grants         [NUM_CHANNELS] [  NUM_TEN];
    longint unsigned   scrub_grants   [NUM_CHANNELS];
    int unsigned       age            [NUM_CHANNELS] [  NUM_REQ];
    int unsigned       max_age        [NUM_CHANNELS] [  NUM_REQ];
    int unsigned       max_count      [     NUM_TEN];
    int                last_grant     [NUM_CHANNELS];

    function new(virtual stk_qos_if vif);
      this.vif = vif;
      model    = new();
    endfunction

    function void fail(string message);
      errors++;
      if (errors < 20) $display("FAIL: %s", message);
    endfunction

    // ---- Stimulus helpers ------------------------------------------------------

    function stk_chan_req_t make_head(int unsigned port, int unsigned tenant);
      stk_chan_req_t request;
      request            = '0;
      request.write      = 1'($urandom_range(1, 0));
      request.partial    = 1'($urandom_range(1, 0));
      request.lc         = 1'($urandom_range(1, 0));
      request.tenant     = stk_tenant_t'(tenant);
      request.port       = PORT_W'(port);
      request.slot       = 7'($urandom_range(127, 0));
      request.bank_group = 2'($urandom_range(3, 0));
      request.bank       = 2'($urandom_range(3, 0));
      request.row        = 15'(serial);
      request.column     = 4'($urandom_range(15, 0));
      serial++;
      return request;
    endfunction

    function stk_chan_req_t make_scrub();
      stk_chan_req_t request;
      request         = make_head(0, $urandom_range(7, 0));
      request.write   = 1'b1;
      request.partial = 1'b1;
      request.scrub   = 1'b1;
      return request;
    endfunction

    function void add_lines(int unsigned c, int unsigned p, int unsigned t, int unsigned lines);
      if (pending[c][p][t] == 0) head[c][p][t] = make_head(p, t);
      pending[c][p][t] += lines;
    endfunction

    function void clear_traffic();
      foreach (pending[c, p, t]) pending[c][p][t] = 0;
      foreach (scrub_left[c]) scrub_left[c] = 0;
      clear_queues();
    endfunction

    function void clear_stats();
      foreach (grants[c, t]) grants[c][t] = 0;
      foreach (scrub_grants[c]) scrub_grants[c] = 0;
      foreach (age[c, h]) age[c][h] = 0;
      foreach (max_age[c, h]) max_age[c][h] = 0;
      foreach (max_count[t]) max_count[t] = 0;
      foreach (last_grant[c]) last_grant[c] = -1;
    endfunction

    function void default_cfg();
      cfg = STK_QOS_CFG_RESET;
    endfunction

    function int unsigned tenant_entries(int unsigned c, int unsigned t);
      return queued[c][t];
    endfunction

    function void enqueue(int unsigned c, int tenant);
      entries[c].push_back(tenant);
      if (tenant >= 0) queued[c][tenant]++;
    endfunction

    function void retire(int unsigned c, int unsigned index);
      if (entries[c][index] >= 0) queued[c][entries[c][index]]--;
      entries[c].delete(index);
    endfunction

    function void clear_queues();
      foreach (entries[c]) entries[c].delete();
      foreach (queued[c, t]) queued[c][t] = 0;
    endfunction

    // ---- Reset -----------------------------------------------------------------

    task automatic reset_dut();
      vif.rst_ni  <= 1'b0;
      vif.qos_cfg <= cfg;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        vif.enq_ready[c]   <= 1'b0;
        vif.scrub_valid[c] <= 1'b0;
        vif.scrub_req[c]   <= '0;
        vif.free_count[c]  <= 7'(QUEUE_DEPTH);
        for (int unsigned t = 0; t < NUM_TEN; t++) vif.tenant_count[c][t] <= '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          vif.req_valid[c][p] <= '0;
          for (int unsigned t = 0; t < NUM_TEN; t++) vif.req[c][p][t] <= '0;
        end
      end
      repeat (3) @(posedge vif.clk_i);
      @(negedge vif.clk_i);
      vif.rst_ni <= 1'b1;
      model.reset();
      foreach (model.in_valid[c, p, t]) model.in_valid[c][p][t] = 0;
      foreach (model.in_write[c, p, t]) model.in_write[c][p][t] = 0;
      foreach (model.in_count[c, t]) model.in_count[c][t] = 0;
      foreach (model.in_scrub[c]) model.in_scrub[c] = 0;
      foreach (model.in_free[c]) model.in_free[c] = QUEUE_DEPTH;
      model_first_edge();
      clear_stats();
    endtask

    // Reset is released at a falling edge, so the design sees one clock edge
    // with the inputs still as they were and enq_ready low
    function void model_first_edge();
      int ignored[NUM_CHANNELS];
      foreach (model.in_ready[c]) model.in_ready[c] = 0;
      model.step(cfg, ignored);
    endfunction

    // ---- One cycle -------------------------------------------------------------
    // Inputs are driven at the falling edge and the outputs are compared with
    // the model just after it. Blocking assignments keep the simulator from
    // forking a process for every input.

    // Heads shown by a port that presents one write per cycle, rotating over
    // its queues whose head is a write as stk_port_tq does. Reads are shown.
    function void show_one_write();
      localparam int unsigned LISTS = NUM_CHANNELS * NUM_TEN;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        int chosen = -1;
        for (int unsigned i = 0; i < LISTS; i++) begin
          int unsigned l = (write_next[p] + i) % LISTS;
          int unsigned c = l / NUM_TEN;
          int unsigned t = l % NUM_TEN;
          if (pending[c][p][t] > 0 && head[c][p][t].write) begin
            chosen = int'(l);
            break;
          end
        end
        if (chosen >= 0) write_next[p] = (chosen + 1) % LISTS;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          for (int unsigned t = 0; t < NUM_TEN; t++) begin
            write_shown[c][p][t] = (pending[c][p][t] > 0) &&
                (!head[c][p][t].write || chosen == int'(c * NUM_TEN + t));
          end
        end
      end
    endfunction

    task automatic cycle();
      int expected  [NUM_CHANNELS];
      bit tokens_now[     NUM_TEN];
      bit shown     [NUM_CHANNELS] [NUM_PORTS][NUM_TEN];

      @(negedge vif.clk_i);
      vif.qos_cfg = cfg;
      if (rotate_writes) show_one_write();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned occupancy = entries[c].size();
        bit          ready = (occupancy < QUEUE_DEPTH) && ($urandom_range(99, 0) < ready_percent);
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          logic [NUM_TEN-1:0] valid_vec = '0;
          for (int unsigned t = 0; t < NUM_TEN; t++) begin
            if (rotate_writes) shown[c][p][t] = write_shown[c][p][t];
            else shown[c][p][t] = (pending[c][p][t] > 0) && ($urandom_range(99, 0) >= hide_percent);
            valid_vec[t] = shown[c][p][t];
            vif.req[c][p][t] = shown[c][p][t] ? head[c][p][t] : stk_chan_req_t'({$urandom, $urandom});
            model.in_valid[c][p][t] = shown[c][p][t];
            model.in_write[c][p][t] = shown[c][p][t] && head[c][p][t].write;
          end
          vif.req_valid[c][p] = valid_vec;
        end
        if (scrub_left[c] > 0 && scrub_head[c] == '0) scrub_head[c] = make_scrub();
        vif.scrub_valid[c] = (scrub_left[c] > 0);
        vif.scrub_req[c]   = (scrub_left[c] > 0) ? scrub_head[c] : stk_chan_req_t'({$urandom, $urandom});
        model.in_scrub[c] = (scrub_left[c] > 0);
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          int unsigned count = tenant_entries(c, t);
          vif.tenant_count[c][t] = 7'(count);
          model.in_count[c][t]   = count;
        end
        vif.free_count[c] = 7'(QUEUE_DEPTH - occupancy);
        vif.enq_ready[c]  = ready;
        model.in_free[c]  = QUEUE_DEPTH - occupancy;
        model.in_ready[c] = ready;
      end

      #1ps;
      foreach (tokens_now[t]) tokens_now[t] = model.has_tokens(t);
      model.step(cfg, expected);

      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        int            granted = -1;
        int unsigned   grant_count = 0;
        stk_chan_req_t expected_req;

        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          `QOS_CHECK(vif.has_tokens[c][t] == tokens_now[t], $sformatf(
                     "channel %0d tenant %0d has_tokens %0b, model %0b",
                     c,
                     t,
                     vif.has_tokens[c][t],
                     tokens_now[t]
                     ));
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (vif.grant[c][p][t]) begin
              granted = int'(t * NUM_PORTS + p);
              grant_count++;
            end
          end
        end
        if (vif.scrub_grant[c]) begin
          granted = int'(SCRUB);
          grant_count++;
        end
        `QOS_CHECK(grant_count <= 1, $sformatf(
                   "channel %0d: %0d grants in one cycle", c, grant_count));
        `QOS_CHECK(granted == expected[c], $sformatf(
                   "channel %0d: granted %0d, model expects %0d", c, granted, expected[c]));
        `QOS_CHECK(vif.enq_valid[c] == (granted >= 0), $sformatf(
                   "channel %0d: enq_valid does not match the grant", c));

        expected_req = '0;
        if (expected[c] == int'(SCRUB)) begin
          expected_req    = scrub_head[c];
          expected_req.lc = 1'b0;
        end else if (expected[c] >= 0) begin
          int unsigned t = expected[c] / NUM_PORTS;
          expected_req    = head[c][expected[c]%NUM_PORTS][t];
          expected_req.lc = cfg.latency_class[t];
        end
        `QOS_CHECK(vif.enq_req[c] == expected_req, $sformatf(
                   "channel %0d: enq_req %h, expected %h", c, vif.enq_req[c], expected_req));
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          bit charged = (expected[c] >= 0) && (expected[c] != int'(SCRUB)) &&
              (expected[c] / NUM_PORTS == t);
          `QOS_CHECK(vif.charge[c][t] == charged, $sformatf(
                     "channel %0d: charge of tenant %0d", c, t));
        end

        // Rules that hold whatever the model says
        if (granted >= 0 && granted != int'(SCRUB)) begin
          int unsigned t = granted / NUM_PORTS;
          `QOS_CHECK(tenant_entries(c, t) < cfg.entry_cap[t], $sformatf(
                     "channel %0d: tenant %0d admitted at its entry cap", c, t));
          `QOS_CHECK(cfg.latency_class[t] || QUEUE_DEPTH - entries[c].size() > cfg.lc_reserve,
                     $sformatf("channel %0d: tenant %0d took a reserved entry", c, t));
        end
        if (granted == int'(SCRUB)) begin
          `QOS_CHECK(QUEUE_DEPTH - entries[c].size() > cfg.lc_reserve, $sformatf(
                     "channel %0d: scrub took a reserved entry", c));
        end

        // Ages of presented heads
        for (int unsigned h = 0; h < NUM_REQ; h++) begin
          bit is_shown = (h == SCRUB) ? (scrub_left[c] > 0) : shown[c][h%NUM_PORTS][h/NUM_PORTS];
          if (is_shown) begin
            if (age[c][h] > max_age[c][h]) max_age[c][h] = age[c][h];
            age[c][h] = (granted == int'(h)) ? 0 : age[c][h] + 1;
          end
        end

        // Heads and queue move
        last_grant[c] = granted;
        if (granted == int'(SCRUB)) begin
          scrub_left[c]--;
          scrub_head[c] = '0;
          scrub_grants[c]++;
          enqueue(c, -1);
        end else if (granted >= 0) begin
          int unsigned p = granted % NUM_PORTS;
          int unsigned t = granted / NUM_PORTS;
          pending[c][p][t]--;
          head[c][p][t] = make_head(p, t);
          grants[c][t]++;
          enqueue(c, t);
        end
        if (entries[c].size() > 0 && $urandom_range(99, 0) < retire_percent) begin
          retire(c, $urandom_range(entries[c].size() - 1, 0));
        end
        for (int unsigned t = 0; t < NUM_TEN; t++) begin
          int unsigned count = tenant_entries(c, t);
          if (count > max_count[t]) max_count[t] = count;
        end
      end
    endtask

    task automatic run_cycles(int unsigned length);
      repeat (length) cycle();
    endtask

    function longint unsigned tenant_total(int unsigned t);
      longint unsigned n = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) n += grants[c][t];
      return n;
    endfunction

    function void start(int unsigned hide, int unsigned ready, int unsigned retire);
      rotate_writes = 1'b0;
      foreach (write_next[p]) write_next[p] = 0;
      hide_percent   = hide;
      ready_percent  = ready;
      retire_percent = retire;
    endfunction

    // ==========================================================================
    // Shares under saturation
    // ==========================================================================

    task automatic test_shares(int unsigned length, int unsigned ready);
      int unsigned     weight    [4] = '{4, 3, 2, 1};
      longint unsigned total = 0;

      default_cfg();
      for (int unsigned t = 0; t < NUM_TEN; t++) cfg.quantum[t] = (t < 4) ? 8'(weight[t]) : 8'd1;
      clear_traffic();
      start(0, ready, 100);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          for (int unsigned t = 0; t < 4; t++) add_lines(c, p, t, length);
        end
      end
      run_cycles(length);

      for (int unsigned t = 0; t < 4; t++) total += tenant_total(t);
      `QOS_CHECK(total > 0, "no grants under saturation");
      for (int unsigned t = 0; t < 4; t++) begin
        real share = real'(tenant_total(t)) / real'(total);
        real target = real'(weight[t]) / 10.0;
        real deviation = (share - target) / target;
        $display("shares (ready %0d%%, %0d cycles): tenant %0d %0d of %0d lines, %.4f against %.2f",
                 ready, length, t, tenant_total(t), total, share, target);
        `QOS_CHECK(deviation < 0.01 && deviation > -0.01, $sformatf(
                   "tenant %0d share %.4f, target %.2f", t, share, target));
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          longint unsigned channel_total = 0;
          real channel_share;
          for (int unsigned u = 0; u < 4; u++) channel_total += grants[c][u];
          channel_share = real'(grants[c][t]) / real'(channel_total);
          `QOS_CHECK(
              (channel_share - target) / target < 0.01 && (channel_share - target) / target > -0.01,
              $sformatf("channel %0d tenant %0d share %.4f", c, t, channel_share));
        end
      end
      if (ready == 100) begin
        `QOS_CHECK(total == longint'(length) * NUM_CHANNELS,
                   "idle channel cycles under saturation");
      end
    endtask

    // Tenant t sends from every port p with p % 4 == t, and each port shows one
    // write head per cycle as stk_port_tq does, so a tenant is often not shown
    // on a channel when a round ends. With eight ports every tenant has two
    // ports, as in the stk_nat share test, and the shares are checked. With
    // four ports every tenant has one port, whose single shown write limits the
    // tenant of the largest share before the arbiter does, so the shares are
    // only reported.
    task automatic test_shares_hidden(int unsigned length, int unsigned ready);
      int unsigned     weight    [4] = '{4, 3, 2, 1};
      longint unsigned total = 0;

      default_cfg();
      for (int unsigned t = 0; t < NUM_TEN; t++) cfg.quantum[t] = (t < 4) ? 8'(weight[t]) : 8'd1;
      clear_traffic();
      start(0, ready, 100);
      rotate_writes = 1'b1;
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) add_lines(c, p, p % 4, length);
      end
      run_cycles(length);

      for (int unsigned t = 0; t < 4; t++) total += tenant_total(t);
      `QOS_CHECK(total > 0, "no grants with hidden writes");
      for (int unsigned t = 0; t < 4; t++) begin
        real share = real'(tenant_total(t)) / real'(total);
        real target = real'(weight[t]) / 10.0;
        real deviation = (share - target) / target;
        $display(
            "shares with one write shown per port (ready %0d%%, %0d cycles): tenant %0d %0d of %0d lines, %.4f against %.2f",
            ready, length, t, tenant_total(t), total, share, target);
        if (NUM_PORTS >= 8) begin
          `QOS_CHECK(deviation < 0.01 && deviation > -0.01, $sformatf(
                     "hidden writes: tenant %0d share %.4f, target %.2f", t, share, target));
        end
      end
    endtask

    // ==========================================================================
    // Token buckets
    // ==========================================================================

    // One tenant saturates every port of every channel under a rate limit
    task automatic test_bucket_rate(int unsigned rate, int unsigned depth, int unsigned length);
      longint unsigned total;
      longint unsigned half;
      real             expected;

      default_cfg();
      cfg.work_conserving = '0;
      cfg.token_rate[0]   = 12'(rate);
      cfg.token_depth[0]  = 12'(depth);
      clear_traffic();
      start(0, 100, 100);
      reset_dut();
      // Let the bucket settle at its depth before the traffic starts
      run_cycles(depth + 2);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) add_lines(c, p, 0, length);
      end
      run_cycles(length / 2);
      half = tenant_total(0);
      run_cycles(length - length / 2);
      total = tenant_total(0);
      expected = real'(depth) + real'(rate) * real'(length) / 256.0;
      $display("bucket rate %0d/256, depth %0d: %0d lines in %0d cycles, expected %.1f", rate,
               depth, total, length, expected);
      `QOS_CHECK(real'(total) <= expected + NUM_CHANNELS + 1 && real'(total) >= expected - 2,
                 $sformatf(
                 "bucket rate %0d: %0d lines in %0d cycles, expected %.1f",
                 rate,
                 total,
                 length,
                 expected));
      expected = real'(rate) * real'(length - length / 2) / 256.0;
      `QOS_CHECK(
          real'(total - half) <= expected + NUM_CHANNELS + 1 &&
                real'(total - half) >= expected - NUM_CHANNELS - 1,
          $sformatf(
          "bucket rate %0d: %0d lines in the second half, expected %.1f",
          rate,
          total - half,
          expected));
    endtask

    // A full bucket is spent at four lines a cycle, one on every channel
    task automatic test_bucket_burst(int unsigned depth);
      int unsigned four_cycles = 0;
      int unsigned limit;

      default_cfg();
      cfg.work_conserving = '0;
      cfg.token_rate[2]   = 12'd0;
      cfg.token_depth[2]  = 12'(depth);
      clear_traffic();
      start(0, 100, 100);
      reset_dut();
      run_cycles(4);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) add_lines(c, p, 2, 4 * depth);
      end
      limit = depth / NUM_CHANNELS;
      for (int unsigned i = 0; i < depth; i++) begin
        int unsigned granted_channels = 0;
        cycle();
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) granted_channels += (last_grant[c] >= 0);
        if (granted_channels == NUM_CHANNELS) four_cycles++;
      end
      $display("bucket burst depth %0d: %0d lines, %0d cycles with four charges", depth,
               tenant_total(2), four_cycles);
      `QOS_CHECK(four_cycles == limit, $sformatf(
                 "burst of depth %0d: %0d cycles with four charges, expected %0d",
                 depth,
                 four_cycles,
                 limit));
      `QOS_CHECK(tenant_total(2) == depth, $sformatf(
                 "burst of depth %0d at rate 0 gave %0d lines", depth, tenant_total(2)));
    endtask

    // Without tokens a work-conserving tenant still takes idle bandwidth
    task automatic test_bucket_borrow(int unsigned length);
      default_cfg();
      cfg.token_rate[5]      = 12'd0;
      cfg.token_depth[5]     = 12'd1;
      cfg.work_conserving    = '0;
      cfg.work_conserving[5] = 1'b1;
      clear_traffic();
      start(0, 100, 100);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) add_lines(c, 0, 5, length);
      run_cycles(length);
      $display("bucket borrow: %0d lines in %0d cycles at rate 0", tenant_total(5), length);
      `QOS_CHECK(tenant_total(5) == longint'(length) * NUM_CHANNELS,
                 "work-conserving tenant without tokens was not served alone");
    endtask

    // ==========================================================================
    // Precedence
    // ==========================================================================

    task automatic test_precedence();
      int unsigned order[$];
      int unsigned expected_order[$];

      // Tenant 1 latency class, tenant 2 plain, tenant 3 work-conserving with
      // no tokens left, scrub last
      default_cfg();
      cfg.work_conserving = 8'b0000_1000;
      cfg.latency_class   = 8'b0000_0010;
      cfg.token_rate[3]   = 12'd0;
      cfg.token_depth[3]  = 12'd1;
      cfg.starve_cap      = '0;
      clear_traffic();
      start(0, 100, 100);
      reset_dut();
      add_lines(0, 0, 3, 2);
      run_cycles(4);
      `QOS_CHECK(!model.has_tokens(3), "precedence: tenant 3 still has tokens");
      add_lines(0, NUM_PORTS - 1, 3, 6);
      add_lines(0, 0, 2, 6);
      add_lines(0, 0, 1, 4);
      add_lines(0, NUM_PORTS / 2, 1, 4);
      scrub_left[0] = 3;
      for (int i = 0; i < 8; i++) expected_order.push_back(1);
      for (int i = 0; i < 6; i++) expected_order.push_back(2);
      for (int i = 0; i < 6; i++) expected_order.push_back(3);
      for (int i = 0; i < 3; i++) expected_order.push_back(8);
      for (int i = 0; i < 30; i++) begin
        cycle();
        if (last_grant[0] >= 0) begin
          order.push_back(last_grant[0] == int'(SCRUB) ? 8 : last_grant[0] / NUM_PORTS);
        end
      end
      `QOS_CHECK(order == expected_order, $sformatf(
                 "precedence order %p, expected %p", order, expected_order));

      // A starving head goes ahead of the latency class
      cfg.starve_cap = 16'd20;
      clear_traffic();
      clear_stats();
      for (int unsigned p = 0; p < NUM_PORTS; p++) add_lines(0, p, 1, 1000);
      add_lines(0, 0, 2, 1);
      for (int i = 0; i < 60 && pending[0][0][2] > 0; i++) cycle();
      $display("precedence: plain head granted after %0d cycles behind the latency class",
               max_age[0][2*NUM_PORTS]);
      `QOS_CHECK(
          pending[0][0][2] == 0 && max_age[0][2*NUM_PORTS] >= 20 &&
                max_age[0][2*NUM_PORTS] < 20 + NUM_REQ,
          $sformatf("starving head waited %0d cycles with cap 20", max_age[0][2*NUM_PORTS]));
      `QOS_CHECK(model.by_starvation[0],
                 "plain head behind the latency class not served as starving");
    endtask

    // ==========================================================================
    // Starvation caps
    // ==========================================================================
    // Tenant 0 is latency class and floods every head slot it has, so without
    // a cap every other head, and the scrubber, waits for ever.

    task automatic test_starvation(int unsigned cap, int unsigned length);
      int unsigned worst = 0;
      int unsigned worst_scrub = 0;
      int unsigned worst_latency = 0;
      int unsigned latency_bound;

      default_cfg();
      cfg.latency_class[0] = 1'b1;
      cfg.starve_cap       = 16'(cap);
      clear_traffic();
      start(0, 100, 100);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          for (int unsigned t = 0; t < NUM_TEN; t++) add_lines(c, p, t, length);
        end
        scrub_left[c] = length;
      end
      run_cycles(length);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned h = NUM_PORTS; h < NUM_HEADS; h++) begin
          if (max_age[c][h] > worst) worst = max_age[c][h];
        end
        if (max_age[c][SCRUB] > worst_scrub) worst_scrub = max_age[c][SCRUB];
        for (int unsigned h = 0; h < NUM_PORTS; h++) begin
          if (max_age[c][h] > worst_latency) worst_latency = max_age[c][h];
        end
      end
      // Latency-class bound of doc/qos.rst, one latency-class tenant
      if (cap == 0) latency_bound = NUM_PORTS - 1;
      else if (cap >= NUM_REQ + NUM_PORTS - 2) latency_bound = NUM_REQ + NUM_PORTS - 2;
      else latency_bound = cap + NUM_REQ - 1;
      $display(
          "starvation cap %0d: longest wait %0d cycles, scrub %0d, latency class %0d (bound %0d), %0d requesters",
          cap, worst, worst_scrub, worst_latency, latency_bound, NUM_REQ);
      `QOS_CHECK(worst_latency <= latency_bound, $sformatf(
                 "starvation cap %0d: latency-class head waited %0d cycles, bound %0d",
                 cap,
                 worst_latency,
                 latency_bound));
      if (cap == 0) begin
        `QOS_CHECK(worst >= length - 1 && worst_scrub >= length - 1,
                   "heads behind the latency class were served without a starvation cap");
      end else begin
        `QOS_CHECK(
            worst <= cap + NUM_REQ - 1 && worst_scrub <= cap + NUM_REQ - 1, $sformatf(
            "starvation cap %0d: a head waited %0d cycles, the scrub %0d", cap, worst, worst_scrub
            ));
        `QOS_CHECK(worst >= cap, "starvation test did not hold any head back");
      end
    endtask

    // ==========================================================================
    // Reservation and entry caps
    // ==========================================================================

    task automatic test_reserve(int unsigned reserve, int unsigned length);
      int unsigned worst_lc = 0;
      int unsigned lc_grants = 0;

      default_cfg();
      cfg.latency_class[6] = 1'b1;
      cfg.lc_reserve       = 7'(reserve);
      cfg.starve_cap       = '0;
      clear_traffic();
      start(0, 100, 20);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          for (int unsigned t = 0; t < 4; t++) add_lines(c, p, t, length);
        end
      end
      for (int unsigned i = 0; i < length; i++) begin
        // One latency-class line now and then, on a queue full of others
        if (i % 97 == 50) begin
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) add_lines(c, i % NUM_PORTS, 6, 1);
        end
        cycle();
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          int unsigned plain = 0;
          foreach (entries[c][e]) plain += (entries[c][e] != 6);
          `QOS_CHECK(plain <= QUEUE_DEPTH - reserve, $sformatf(
                     "channel %0d: %0d plain entries with %0d reserved", c, plain, reserve));
        end
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        lc_grants += grants[c][6];
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (max_age[c][6*NUM_PORTS+p] > worst_lc) worst_lc = max_age[c][6*NUM_PORTS+p];
        end
      end
      $display("reserve %0d: %0d latency-class lines, longest wait %0d cycles", reserve, lc_grants,
               worst_lc);
      `QOS_CHECK(lc_grants == NUM_CHANNELS * ((length + 46) / 97), "latency-class lines were lost");
      `QOS_CHECK(worst_lc == 0, $sformatf(
                 "latency-class line waited %0d cycles on a full queue", worst_lc));
    endtask

    task automatic test_entry_cap(int unsigned cap, int unsigned length);
      default_cfg();
      cfg.entry_cap[1] = 7'(cap);
      clear_traffic();
      start(0, 100, 30);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          add_lines(c, p, 1, length);
          add_lines(c, p, 2, length);
        end
      end
      run_cycles(length);
      $display("entry cap %0d: tenant 1 held at most %0d entries, tenant 2 %0d", cap, max_count[1],
               max_count[2]);
      `QOS_CHECK(max_count[1] == cap, $sformatf(
                 "entry cap %0d: tenant 1 reached %0d entries", cap, max_count[1]));
      `QOS_CHECK(max_count[2] > cap, "entry cap test did not fill the queue");
    endtask

    // ==========================================================================
    // Random traffic and commits under traffic
    // ==========================================================================

    function void random_cfg();
      for (int unsigned t = 0; t < NUM_TEN; t++) begin
        cfg.quantum[t] = ($urandom_range(5, 0) == 0) ? 8'd255 : 8'($urandom_range(8, 1));
        cfg.token_rate[t] = ($urandom_range(3, 0) == 0) ? 12'($urandom_range(4095, 0)) :
            12'($urandom_range(600, 0));
        cfg.token_depth[t] = 12'($urandom_range(64, 1));
        cfg.work_conserving[t] = 1'($urandom_range(1, 0));
        cfg.latency_class[t] = ($urandom_range(5, 0) == 0);
        cfg.entry_cap[t] = ($urandom_range(2, 0) == 0) ? 7'($urandom_range(8, 1)) :
            7'($urandom_range(64, 1));
      end
      cfg.starve_cap = ($urandom_range(3, 0) == 0) ? 16'd0 : 16'($urandom_range(200, 1));
      cfg.lc_reserve = 7'($urandom_range(32, 0));
    endfunction

    task automatic test_random(int unsigned length);
      longint unsigned total = 0;
      default_cfg();
      random_cfg();
      clear_traffic();
      start(20, 90, 45);
      reset_dut();
      for (int unsigned i = 0; i < length; i++) begin
        // COMMIT.QOS under traffic
        if ($urandom_range(999, 0) == 0) random_cfg();
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          if ($urandom_range(3, 0) == 0) begin
            add_lines(c, $urandom_range(NUM_PORTS - 1, 0), $urandom_range(NUM_TEN - 1, 0),
                      $urandom_range(4, 1));
          end
          if (scrub_left[c] == 0 && $urandom_range(199, 0) == 0) scrub_left[c] = 1;
        end
        cycle();
      end
      for (int unsigned t = 0; t < NUM_TEN; t++) total += tenant_total(t);
      $display("random: %0d lines admitted in %0d cycles", total, length);
      `QOS_CHECK(total > length, "random run made little progress");
    endtask

    // ==========================================================================
    // Reset under traffic
    // ==========================================================================

    task automatic test_reset_mid_traffic();
      default_cfg();
      random_cfg();
      cfg.starve_cap = 16'd8;
      clear_traffic();
      start(10, 100, 50);
      reset_dut();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          for (int unsigned t = 0; t < NUM_TEN; t++) add_lines(c, p, t, 50);
        end
        scrub_left[c] = 10;
      end
      run_cycles(137);
      // Reset lands mid-cycle with requests presented, and the channels drop
      // enq_ready while they are in reset
      #1;
      vif.rst_ni <= 1'b0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) vif.enq_ready[c] <= 1'b0;
      repeat (2) begin
        @(negedge vif.clk_i);
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          `QOS_CHECK(!vif.enq_valid[c], "enqueue in reset without enq_ready");
        end
      end
      // Release at the falling edge, the first cycle after it is checked
      clear_queues();
      vif.rst_ni <= 1'b1;
      model.reset();
      model_first_edge();
      run_cycles(300);
    endtask

    task automatic run();
      serial = 0;
      foreach (scrub_head[c]) scrub_head[c] = '0;
      test_shares(200000, 100);
      test_shares(20000, 60);
      test_shares_hidden(100000, 100);
      test_shares_hidden(100000, 35);
      test_bucket_rate(300, 64, 20000);
      test_bucket_rate(40, 16, 20000);
      test_bucket_burst(64);
      test_bucket_borrow(2000);
      test_precedence();
      test_starvation(0, 3000);
      test_starvation(50, 20000);
      test_starvation(100, 20000);
      test_reserve(8, 20000);
      test_entry_cap(3, 5000);
      test_random(100000);
      test_reset_mid_traffic();
    endtask
  endclass

endpackage
