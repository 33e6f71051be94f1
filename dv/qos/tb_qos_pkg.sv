// ============================================================================
// tb_qos_pkg.sv
// Arbiter reference model, requesters and stk_qos checks
// ============================================================================

package tb_qos_pkg;

  import stk_pkg::*;

  localparam int unsigned NUM_REQ = 9;
  localparam int unsigned NUM_TEN = NUM_TENANTS;

  // ==========================================================================
  // Reference model of the admission rule
  // ==========================================================================

  class qos_model;
    int unsigned deficit     [NUM_TEN];
    int unsigned tenant_next;
    int unsigned port_next   [NUM_TEN];

    function void reset();
      foreach (deficit[t]) deficit[t] = 0;
      foreach (port_next[t]) port_next[t] = 0;
      tenant_next = 0;
    endfunction

    // Returns the granted requester, or -1, and advances the state as the
    // clock edge at the end of the cycle does.
    function int step(bit valid[NUM_REQ], int unsigned tenant[NUM_REQ], bit ready,
                      int unsigned quantum[NUM_TEN]);
      bit requesting[NUM_TEN];
      bit eligible[NUM_TEN];
      bit any_request = 0;
      bit any_credit = 0;
      bit replenish;
      int winner_tenant = -1;
      int winner_port = -1;

      foreach (requesting[t]) requesting[t] = 0;
      foreach (valid[p]) if (valid[p]) requesting[tenant[p]] = 1;
      foreach (requesting[t]) begin
        any_request |= requesting[t];
        any_credit |= requesting[t] && deficit[t] > 0;
      end
      replenish = any_request && !any_credit;
      foreach (eligible[t]) eligible[t] = requesting[t] && (replenish || deficit[t] > 0);

      for (int i = 0; i < NUM_TEN; i++) begin
        int t = (tenant_next + i) % NUM_TEN;
        if (eligible[t]) begin
          winner_tenant = t;
          break;
        end
      end
      if (winner_tenant >= 0) begin
        for (int i = 0; i < NUM_REQ; i++) begin
          int p = (port_next[winner_tenant] + i) % NUM_REQ;
          if (valid[p] && tenant[p] == winner_tenant) begin
            winner_port = p;
            break;
          end
        end
      end

      if (replenish) foreach (deficit[t]) deficit[t] = quantum[t];
      if (!ready || winner_tenant < 0) return -1;
      if (deficit[winner_tenant] > 0) deficit[winner_tenant]--;
      tenant_next = (winner_tenant + 1) % NUM_TEN;
      port_next[winner_tenant] = (winner_port + 1) % NUM_REQ;
      return winner_port;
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

    // Requester heads
    bit                head_valid [NUM_REQ];
    int unsigned       head_tenant[NUM_REQ];
    stk_chan_req_t     head       [NUM_REQ];
    int unsigned       quantum    [NUM_TEN];

    function new(virtual stk_qos_if vif);
      this.vif = vif;
      model    = new();
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) begin
        errors++;
        if (errors < 20) $display("FAIL: %s", message);
      end
    endfunction

    function stk_chan_req_t make_head(int unsigned port, int unsigned tenant);
      stk_chan_req_t request;
      request        = '0;
      request.tenant = stk_tenant_t'(tenant);
      request.slot   = 7'(port);
      request.row    = 15'(serial);
      request.column = 4'($urandom_range(15, 0));
      request.write  = $urandom_range(1, 0);
      serial++;
      return request;
    endfunction

    task automatic apply_quanta();
      for (int t = 0; t < NUM_TEN; t++) vif.qos_cfg.quantum[t] <= 8'(quantum[t]);
    endtask

    task automatic drive_heads();
      for (int p = 0; p < NUM_REQ; p++) begin
        vif.req_valid[p] <= head_valid[p];
        vif.req[p]       <= head_valid[p] ? head[p] : make_head(p, $urandom_range(7, 0));
      end
    endtask

    task automatic reset_dut();
      vif.rst_ni    <= 1'b0;
      vif.enq_ready <= 1'b0;
      foreach (head_valid[p]) head_valid[p] = 0;
      drive_heads();
      repeat (3) @(posedge vif.clk_i);
      @(negedge vif.clk_i);
      vif.rst_ni <= 1'b1;
      model.reset();
    endtask

    // One cycle: inputs are driven after the rising edge, the outputs are
    // compared with the model at the falling edge, and the model advances.
    task automatic cycle(bit ready, output int granted);
      bit          valid      [NUM_REQ];
      int unsigned tenant     [NUM_REQ];
      int          expected;
      int unsigned grants = 0;
      @(posedge vif.clk_i);
      drive_heads();
      vif.enq_ready <= ready;
      @(negedge vif.clk_i);
      foreach (valid[p]) begin
        valid[p]  = head_valid[p];
        tenant[p] = head_tenant[p];
      end
      expected = model.step(valid, tenant, ready, quantum);
      granted  = -1;
      for (int p = 0; p < NUM_REQ; p++) begin
        if (vif.grant[p]) begin
          grants++;
          granted = p;
        end
      end
      check(grants <= 1, $sformatf("%0d grants in one cycle", grants));
      check(ready || grants == 0, "grant while enq_ready is low");
      check(granted < 0 || head_valid[granted], "grant to an idle requester");
      check(granted == expected, $sformatf("granted %0d, model expects %0d", granted, expected));
      check(vif.enq_valid == (granted >= 0), "enq_valid_o does not match the grant");
      if (granted >= 0) begin
        check(vif.enq_req == head[granted], "enq_req_o is not the granted head");
      end
    endtask

    // ---- Shares under saturation ---------------------------------------------

    task automatic test_shares(int unsigned length, int unsigned ready_percent);
      int unsigned port_tenant         [NUM_REQ] = '{0, 1, 2, 3, 0, 1, 2, 3, 0};
      int unsigned weight              [      4] = '{4, 3, 2, 1};
      int unsigned tenant_grants       [NUM_TEN];
      int unsigned port_grants         [NUM_REQ];
      int          last_port           [NUM_TEN];
      int unsigned total = 0;
      int unsigned rotation_errors = 0;

      foreach (quantum[t]) quantum[t] = (t < 4) ? weight[t] : 1;
      apply_quanta();
      reset_dut();
      foreach (tenant_grants[t]) tenant_grants[t] = 0;
      foreach (last_port[t]) last_port[t] = -1;
      for (int p = 0; p < NUM_REQ; p++) begin
        port_grants[p] = 0;
        head_valid[p]  = 1;
        head_tenant[p] = port_tenant[p];
        head[p]        = make_head(p, port_tenant[p]);
      end

      for (int unsigned i = 0; i < length; i++) begin
        int granted;
        cycle($urandom_range(99, 0) < ready_percent, granted);
        if (granted >= 0) begin
          int unsigned t = head_tenant[granted];
          // Requesters of one tenant take turns in ascending order
          if (last_port[t] >= 0) begin
            int unsigned next = (last_port[t] + 1) % NUM_REQ;
            while (port_tenant[next] != t) next = (next + 1) % NUM_REQ;
            if (granted != int'(next)) rotation_errors++;
          end
          last_port[t] = granted;
          tenant_grants[t]++;
          port_grants[granted]++;
          total++;
          head[granted] = make_head(granted, t);
        end
      end

      check(rotation_errors == 0, $sformatf(
            "%0d grants out of turn within a tenant", rotation_errors));
      check(total > 0, "no grants under saturation");
      for (int t = 0; t < 4; t++) begin
        real share = real'(tenant_grants[t]) / real'(total);
        real target = real'(weight[t]) / 10.0;
        real deviation = (share - target) / target;
        $display("shares (ready %0d%%): tenant %0d %0d of %0d grants, %.4f against %.2f",
                 ready_percent, t, tenant_grants[t], total, share, target);
        check(deviation < 0.01 && deviation > -0.01, $sformatf(
              "tenant %0d share %.4f, target %.2f", t, share, target));
      end
      for (int p = 0; p < NUM_REQ; p++) begin
        int unsigned peers = 0;
        int unsigned t = port_tenant[p];
        for (int q = 0; q < NUM_REQ; q++) peers += (port_tenant[q] == t);
        check(
            port_grants[p] * peers + peers >= tenant_grants[t] &&
                  port_grants[p] * peers <= tenant_grants[t] + peers,
            $sformatf(
            "requester %0d got %0d of its tenant's %0d grants", p, port_grants[p], tenant_grants[t]
            ));
      end
      if (ready_percent == 100) check(total == length, "idle cycles under saturation");
    endtask

    // ---- Random traffic against the model --------------------------------------

    task automatic test_random(int unsigned length);
      int unsigned grants = 0;
      int unsigned stalls = 0;
      foreach (quantum[t]) quantum[t] = $urandom_range(12, 1);
      apply_quanta();
      reset_dut();
      for (int unsigned i = 0; i < length; i++) begin
        int granted;
        bit ready;
        // Quanta change now and then, as COMMIT.QOS does
        if (i % 2000 == 1999) begin
          foreach (quantum[t])
          quantum[t] = ($urandom_range(3, 0) == 0) ? 255 : $urandom_range(8, 1);
          apply_quanta();
        end
        // Requests arrive and stay until granted
        for (int p = 0; p < NUM_REQ; p++) begin
          if (!head_valid[p] && $urandom_range(3, 0) != 0) begin
            head_valid[p]  = 1;
            head_tenant[p] = ($urandom_range(1, 0) != 0) ? p % NUM_TEN : $urandom_range(7, 0);
            head[p]        = make_head(p, head_tenant[p]);
          end
        end
        ready = ($urandom_range(9, 0) != 0);
        if (i % 500 < 20) ready = 0;
        cycle(ready, granted);
        if (granted >= 0) begin
          head_valid[granted] = 0;
          grants++;
        end else if (!ready) begin
          stalls++;
        end
      end
      $display("random: %0d grants, %0d stalled cycles in %0d", grants, stalls, length);
      check(grants > length / 2, "random run made little progress");
    endtask

    // ---- Reset under traffic --------------------------------------------------

    task automatic test_reset_mid_traffic();
      int granted;
      foreach (quantum[t]) quantum[t] = t + 1;
      apply_quanta();
      reset_dut();
      for (int p = 0; p < NUM_REQ; p++) begin
        head_valid[p]  = 1;
        head_tenant[p] = (p * 3) % NUM_TEN;
        head[p]        = make_head(p, head_tenant[p]);
      end
      repeat (37) begin
        cycle(1'b1, granted);
        if (granted >= 0) head[granted] = make_head(granted, head_tenant[granted]);
      end
      // Reset lands mid-cycle with requests still presented, and the channel
      // drops enq_ready while it is in reset
      #1;
      vif.rst_ni    <= 1'b0;
      vif.enq_ready <= 1'b0;
      repeat (2) begin
        @(negedge vif.clk_i);
        foreach (vif.grant[p]) check(!vif.grant[p], "grant in reset without enq_ready");
      end
      vif.rst_ni <= 1'b1;
      model.reset();
      // The rest of this cycle runs from the reset state with requests
      // presented and no enq_ready
      begin
        bit          valid [NUM_REQ];
        int unsigned tenant[NUM_REQ];
        foreach (valid[p]) begin
          valid[p]  = head_valid[p];
          tenant[p] = head_tenant[p];
        end
        void'(model.step(valid, tenant, 1'b0, quantum));
      end
      // The first cycle after reset must follow the reset state
      repeat (30) begin
        cycle(1'b1, granted);
        if (granted >= 0) head[granted] = make_head(granted, head_tenant[granted]);
      end
    endtask

    task automatic run();
      serial = 0;
      test_shares(20000, 100);
      test_shares(20000, 60);
      test_random(20000);
      test_reset_mid_traffic();
    endtask
  endclass

endpackage
