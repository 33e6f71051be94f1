// ============================================================================
// stk_ecc_tb_pkg.sv
// Vector, driver and scoreboard classes for the ECC testbench
// ============================================================================

package stk_ecc_tb_pkg;

  import stk_pkg::*;

  typedef logic [31:0] tb_tag_t;

  localparam int unsigned LATENCY_LIMIT = 12;

  // ---- Random numbers ------------------------------------------------------
  // xorshift32, so a seed gives the same run on every simulator build

  class tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next() % bound;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // ---- Vectors -------------------------------------------------------------

  class dec_vector;
    int unsigned     index;
    byte             kind;
    int unsigned     errors_injected;
    int unsigned     erasures_injected;
    stk_lane_mask_t  mask;
    stk_word_t       word;
    stk_data_t       data;
    stk_ecc_status_t status;
    int unsigned     sent_cycle;
  endclass

  class enc_vector;
    int unsigned index;
    bit          poison;
    stk_data_t   data;
    stk_word_t   word;
    int unsigned sent_cycle;
  endclass

  class vector_file;
    static function bit read(string path, ref dec_vector dec[$], ref enc_vector enc[$]);
      int             fd;
      int             count;
      string          tag;
      dec_vector      d;
      enc_vector      e;
      int unsigned    index;
      int unsigned    errors;
      int unsigned    erasures;
      int unsigned    ecc_class;
      int unsigned    status_errors;
      int unsigned    status_erasures;
      int unsigned    outside;
      int unsigned    poison;
      string          kind;
      stk_lane_mask_t mask;
      stk_word_t      word;
      stk_data_t      data;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("FAIL: cannot open vector file %s", path);
        return 0;
      end
      while (!$feof(
          fd
      )) begin
        count = $fscanf(fd, "%s", tag);
        if (count != 1) break;
        if (tag == "D") begin
          count = $fscanf(
              fd,
              "%d %s %d %d %h %h %h %d %d %d %d\n",
              index,
              kind,
              errors,
              erasures,
              mask,
              word,
              data,
              ecc_class,
              status_errors,
              status_erasures,
              outside
          );
          if (count != 11) begin
            $display("FAIL: unparsed decoder vector after index %0d", index);
            $fclose(fd);
            return 0;
          end
          d                   = new();
          d.index             = index;
          d.kind              = kind[0];
          d.errors_injected   = errors;
          d.erasures_injected = erasures;
          d.mask              = mask;
          d.word              = word;
          d.data              = data;
          d.status.ecc_class  = stk_ecc_class_e'(ecc_class);
          d.status.errors     = COUNT4_W'(status_errors);
          d.status.erasures   = COUNT4_W'(status_erasures);
          d.status.outside    = outside[0];
          dec.push_back(d);
        end else if (tag == "E") begin
          count = $fscanf(fd, "%d %d %h %h\n", index, poison, data, word);
          if (count != 4) begin
            $display("FAIL: unparsed encoder vector after index %0d", index);
            $fclose(fd);
            return 0;
          end
          e        = new();
          e.index  = index;
          e.poison = poison[0];
          e.data   = data;
          e.word   = word;
          enc.push_back(e);
        end else begin
          $display("FAIL: unknown vector line tag '%s'", tag);
          $fclose(fd);
          return 0;
        end
      end
      $fclose(fd);
      return 1;
    endfunction
  endclass

  // ---- Results -------------------------------------------------------------

  class tb_results;
    int unsigned failures;
    int unsigned checked;
    int unsigned pair_count              [9] [5];
    int unsigned kind_class_count[string]    [4];
    int unsigned beyond_by_f             [9];
    int unsigned miscorrect_by_f         [9];
    int unsigned poison_by_f             [9];
    int unsigned latency_min;
    int unsigned latency_max;
    int unsigned encoder_checked;
    int unsigned resets;
    int unsigned first_cycle_accesses;
    int unsigned loads;
    int unsigned early_loads;
    int unsigned in_flight_at_load;
    int unsigned restarts;
    int unsigned longest_run;

    function new();
      latency_min = '1;
      latency_max = 0;
    endfunction

    function void fail(string message);
      failures++;
      if (failures <= 20) $display("ERROR: %s", message);
    endfunction
  endclass

  // ---- Decoder scoreboard --------------------------------------------------

  class dec_scoreboard;
    dec_vector expected[$];
    tb_results results;
    int unsigned decoder_latency;

    function new(tb_results results, int unsigned decoder_latency);
      this.results         = results;
      this.decoder_latency = decoder_latency;
    endfunction

    function void sent(dec_vector v);
      expected.push_back(v);
    endfunction

    function void observe(int unsigned cycle, tb_tag_t tag, stk_data_t data,
                          stk_ecc_status_t status);
      dec_vector   v;
      int unsigned latency;
      string       kind;
      if (expected.size() == 0) begin
        results.fail($sformatf("decoder output with tag %0d and none expected", tag));
        return;
      end
      v       = expected.pop_front();
      latency = cycle - v.sent_cycle;
      kind    = string'(v.kind);
      results.checked++;
      if (latency < results.latency_min) results.latency_min = latency;
      if (latency > results.latency_max) results.latency_max = latency;
      if (latency != decoder_latency || latency > LATENCY_LIMIT) begin
        results.fail($sformatf("vector %0d latency %0d", v.index, latency));
      end
      if (tag != v.index) begin
        results.fail($sformatf("vector %0d came out with tag %0d", v.index, tag));
      end
      if (status != v.status) begin
        results.fail($sformatf(
                     "vector %0d kind %s e=%0d f=%0d: status %s/%0d/%0d/%0d, expected %s/%0d/%0d/%0d",
                     v.index,
                     kind,
                     v.errors_injected,
                     v.erasures_injected,
                     status.ecc_class.name(),
                     status.errors,
                     status.erasures,
                     status.outside,
                     v.status.ecc_class.name(),
                     v.status.errors,
                     v.status.erasures,
                     v.status.outside
                     ));
      end
      if (data != v.data) begin
        results.fail($sformatf(
                     "vector %0d kind %s e=%0d f=%0d: data differs",
                     v.index,
                     kind,
                     v.errors_injected,
                     v.erasures_injected
                     ));
      end
      results.kind_class_count[kind][v.status.ecc_class]++;
      if (v.kind == "c") results.pair_count[v.erasures_injected][v.errors_injected]++;
      if (v.kind == "b") begin
        results.beyond_by_f[v.erasures_injected]++;
        if (status.ecc_class == ECC_CORRECTED) results.miscorrect_by_f[v.erasures_injected]++;
      end
      if (v.kind == "p" && status.ecc_class == ECC_POISON) begin
        results.poison_by_f[v.erasures_injected]++;
      end
    endfunction

    // Vectors still in the pipeline when reset hits, oldest first
    function void flush(ref dec_vector lost[$]);
      lost = expected;
      expected.delete();
    endfunction
  endclass

  // ---- Encoder scoreboard --------------------------------------------------

  class enc_scoreboard;
    enc_vector expected[$];
    tb_results results;
    int unsigned encoder_latency;

    function new(tb_results results, int unsigned encoder_latency);
      this.results         = results;
      this.encoder_latency = encoder_latency;
    endfunction

    function void observe(int unsigned cycle, tb_tag_t tag, stk_word_t word);
      enc_vector v;
      if (expected.size() == 0) begin
        results.fail($sformatf("encoder output with tag %0d and none expected", tag));
        return;
      end
      v = expected.pop_front();
      results.encoder_checked++;
      if (cycle - v.sent_cycle != encoder_latency) begin
        results.fail($sformatf("encoder vector %0d latency %0d", v.index, cycle - v.sent_cycle));
      end
      if (tag != v.index) begin
        results.fail($sformatf("encoder vector %0d came out with tag %0d", v.index, tag));
      end
      if (word != v.word) begin
        results.fail($sformatf("encoder vector %0d poison %0d: word differs", v.index, v.poison));
      end
    endfunction

    function void flush(ref enc_vector lost[$]);
      lost = expected;
      expected.delete();
    endfunction
  endclass

  // ---- Decoder driver ------------------------------------------------------
  // Keeps a model of the mask that a codeword entering now would use. A load
  // in cycle L leaves the old mask active through L and while
  // erasure_busy is high, and the loaded mask is active from the first cycle
  // after L in which erasure_busy is low.

  class dec_driver;
    virtual stk_ecc_tb_if vif;
    tb_random             rng;
    tb_results            results;
    dec_scoreboard        scoreboard;
    dec_vector            pending          [$];

    stk_lane_mask_t       active_mask;
    bit                   load_outstanding;
    stk_lane_mask_t       load_mask;
    int unsigned          load_cycle;
    bit                   decoy_active;
    int unsigned          decoy_wait;
    stk_lane_mask_t       real_mask;
    int unsigned          rate_percent;
    int unsigned          phase_left;
    int unsigned          run_length;

    function new(virtual stk_ecc_tb_if vif, tb_random rng, tb_results results,
                 dec_scoreboard scoreboard);
      this.vif        = vif;
      this.rng        = rng;
      this.results    = results;
      this.scoreboard = scoreboard;
      reset_model();
    endfunction

    function void reset_model();
      active_mask      = '0;
      load_outstanding = 0;
      decoy_active     = 0;
      run_length       = 0;
    endfunction

    function void idle();
      vif.dec_valid_in = 1'b0;
      vif.erasure_load = 1'b0;
      vif.dec_word     = '0;
      vif.dec_tag_in   = '0;
      vif.erasure_mask = '0;
    endfunction

    function stk_lane_mask_t random_mask(int unsigned count);
      stk_lane_mask_t mask;
      mask = '0;
      while ($countones(mask) < count) mask[rng.below(SYMBOLS)] = 1'b1;
      return mask;
    endfunction

    function void issue_load(int unsigned cycle, stk_lane_mask_t mask);
      vif.erasure_load = 1'b1;
      vif.erasure_mask = mask;
      if (load_outstanding) results.restarts++;
      load_outstanding = 1;
      load_mask        = mask;
      load_cycle       = cycle;
      results.loads++;
      results.in_flight_at_load += scoreboard.expected.size();
    endfunction

    function void step(int unsigned cycle, bit first_cycle);
      dec_vector   head;
      bit          send;
      bit          load;
      int unsigned run_left;

      idle();

      // Mask model
      if (load_outstanding && cycle > load_cycle && !vif.erasure_busy) begin
        active_mask      = load_mask;
        load_outstanding = 0;
      end
      if (vif.erasure_busy && !load_outstanding) begin
        results.fail($sformatf("cycle %0d: erasure_busy with no load outstanding", cycle));
      end
      if (vif.erasure_full != ($countones(active_mask) == MAX_ERASURES)) begin
        results.fail($sformatf(
                     "cycle %0d: erasure_full is %0d for a mask of %0d lanes",
                     cycle,
                     vif.erasure_full,
                     $countones(
                         active_mask
                     )
                     ));
      end

      // Traffic phases from full rate to sparse
      if (phase_left == 0) begin
        case (rng.below(
            5
        ))
          0, 1:    rate_percent = 100;
          2:       rate_percent = 80;
          3:       rate_percent = 50;
          default: rate_percent = 20;
        endcase
        phase_left = 50 + rng.below(300);
      end
      phase_left--;

      send = 0;
      load = 0;
      if (pending.size() != 0) begin
        head = pending[0];

        // A decoy mask is replaced while its build is still running.
        if (decoy_active) begin
          if (decoy_wait == 0) begin
            decoy_active = 0;
            if (vif.erasure_busy) begin
              issue_load(cycle, real_mask);
              load = 1;
            end
          end else begin
            decoy_wait--;
          end
        end

        if (head.mask == active_mask) begin
          send = first_cycle || load_outstanding || rng.chance(rate_percent);
          // Load the next group's mask while this group's last words go in.
          run_left = 1;
          while (run_left < pending.size() && run_left < 3 &&
                 pending[run_left].mask == head.mask) begin
            run_left++;
          end
          if (!load && !load_outstanding && !decoy_active && run_left < pending.size() &&
              pending[run_left].mask != head.mask && rng.chance(
                  40
              )) begin
            issue_load(cycle, pending[run_left].mask);
            results.early_loads++;
            load = 1;
            send = 1;
          end
        end else if (!load && !decoy_active && (!load_outstanding || load_mask != head.mask)) begin
          if (!first_cycle && rng.chance(15)) begin
            real_mask    = head.mask;
            decoy_active = 1;
            decoy_wait   = rng.below(3);
            issue_load(cycle, random_mask(rng.below(MAX_ERASURES + 1)));
          end else begin
            issue_load(cycle, head.mask);
          end
          load = 1;
        end
      end

      if (send) begin
        void'(pending.pop_front());
        head.sent_cycle  = cycle;
        vif.dec_valid_in = 1'b1;
        vif.dec_word     = head.word;
        vif.dec_tag_in   = head.index;
        scoreboard.sent(head);
        run_length++;
        if (run_length > results.longest_run) results.longest_run = run_length;
      end else begin
        run_length = 0;
      end
      if (first_cycle && (send || load)) results.first_cycle_accesses++;
    endfunction
  endclass

  // ---- Encoder driver ------------------------------------------------------

  class enc_driver;
    virtual stk_ecc_tb_if vif;
    tb_random             rng;
    enc_scoreboard        scoreboard;
    enc_vector            pending    [$];

    function new(virtual stk_ecc_tb_if vif, tb_random rng, enc_scoreboard scoreboard);
      this.vif        = vif;
      this.rng        = rng;
      this.scoreboard = scoreboard;
    endfunction

    function void idle();
      vif.enc_valid_in = 1'b0;
      vif.enc_data     = '0;
      vif.enc_poison   = 1'b0;
      vif.enc_tag_in   = '0;
    endfunction

    function void step(int unsigned cycle, bit first_cycle);
      enc_vector v;
      idle();
      if (pending.size() != 0 && (first_cycle || rng.chance(70))) begin
        v                = pending.pop_front();
        v.sent_cycle     = cycle;
        vif.enc_valid_in = 1'b1;
        vif.enc_data     = v.data;
        vif.enc_poison   = v.poison;
        vif.enc_tag_in   = v.index;
        scoreboard.expected.push_back(v);
      end
    endfunction
  endclass

  // ---- Environment ---------------------------------------------------------

  class stk_ecc_tb_env;
    virtual stk_ecc_tb_if vif;
    tb_random             rng;
    tb_results            results;
    dec_scoreboard        dec_board;
    enc_scoreboard        enc_board;
    dec_driver            dec_drive;
    enc_driver            enc_drive;
    int unsigned          dec_total;
    int unsigned          enc_total;

    function new(virtual stk_ecc_tb_if vif, int unsigned seed);
      this.vif  = vif;
      rng       = new(seed);
      results   = new();
      dec_board = new(results, stk_ecc_pkg::DEC_LATENCY);
      enc_board = new(results, stk_ecc_pkg::ENC_LATENCY);
      dec_drive = new(vif, rng, results, dec_board);
      enc_drive = new(vif, rng, enc_board);
    endfunction

    function void check_idle_outputs(int unsigned cycle);
      if (vif.dec_valid_out || vif.enc_valid_out || vif.erasure_busy || vif.erasure_full) begin
        results.fail($sformatf("cycle %0d: output active during reset", cycle));
      end
    endfunction

    task run(string path);
      dec_vector   lost_dec    [$];
      enc_vector   lost_enc    [$];
      int unsigned cycle;
      int unsigned reset_left;
      int unsigned next_reset;
      int unsigned reset_count;
      int unsigned drain;
      bit          first_cycle;

      if (!vector_file::read(path, dec_drive.pending, enc_drive.pending)) begin
        $fatal(1, "FAIL: stk_ecc_tb could not read its vectors");
      end
      dec_total = dec_drive.pending.size();
      enc_total = enc_drive.pending.size();
      $display("stk_ecc_tb: %0d decoder and %0d encoder vectors", dec_total, enc_total);

      // Three resets in mid-traffic, spread over the expected run
      reset_count = 3;
      next_reset  = 2000 + rng.below(4000);

      dec_drive.idle();
      enc_drive.idle();
      vif.rst_n   = 1'b0;
      reset_left  = 3;
      cycle       = 0;
      drain       = 0;
      first_cycle = 0;

      forever begin
        @(negedge vif.clk);
        cycle++;

        // Outputs of the last clock edge
        if (!vif.rst_n) begin
          check_idle_outputs(cycle);
        end else begin
          if (vif.dec_valid_out) begin
            dec_board.observe(cycle, vif.dec_tag_out, vif.dec_data, vif.dec_status);
          end
          if (vif.enc_valid_out) begin
            enc_board.observe(cycle, vif.enc_tag_out, vif.enc_word);
          end
        end

        // Reset release, then the first cycle out of reset carries an access.
        if (reset_left != 0) begin
          dec_drive.idle();
          enc_drive.idle();
          reset_left--;
          if (reset_left != 0) continue;
          vif.rst_n   = 1'b1;
          first_cycle = 1;
        end

        // Reset in mid-traffic for at least one cycle. Lost words are sent
        // again afterwards.
        if (!first_cycle && reset_count != 0 && cycle >= next_reset) begin
          vif.rst_n = 1'b0;
          dec_board.flush(lost_dec);
          enc_board.flush(lost_enc);
          while (lost_dec.size() != 0) dec_drive.pending.push_front(lost_dec.pop_back());
          while (lost_enc.size() != 0) enc_drive.pending.push_front(lost_enc.pop_back());
          dec_drive.reset_model();
          dec_drive.idle();
          enc_drive.idle();
          reset_left = 1 + rng.below(4);
          reset_count--;
          next_reset = cycle + 2000 + rng.below(4000);
          results.resets++;
          continue;
        end

        dec_drive.step(cycle, first_cycle);
        enc_drive.step(cycle, first_cycle);
        first_cycle = 0;

        if (dec_drive.pending.size() == 0 && enc_drive.pending.size() == 0 &&
            dec_board.expected.size() == 0 && enc_board.expected.size() == 0) begin
          drain++;
          if (drain > 20) break;
        end
        if (cycle > 40 * (dec_total + enc_total) + 10000) begin
          results.fail("watchdog: the run did not finish");
          break;
        end
      end
      report();
    endtask

    function void report();
      string names[4] = '{"clean", "corrected", "uncorrectable", "poison"};
      bit    ok;
      int unsigned rate_tenths;

      $display("stk_ecc_tb: decoder latency %0d..%0d cycles (limit %0d)", results.latency_min,
               results.latency_max, LATENCY_LIMIT);
      $display("stk_ecc_tb: %0d decoder and %0d encoder vectors checked", results.checked,
               results.encoder_checked);
      foreach (results.kind_class_count[kind]) begin
        for (int c = 0; c < 4; c++) begin
          if (results.kind_class_count[kind][c] != 0) begin
            $display("stk_ecc_tb:   kind %s %-13s %0d", kind, names[c],
                     results.kind_class_count[kind][c]);
          end
        end
      end
      for (int f = 0; f <= MAX_ERASURES; f++) begin
        if (results.beyond_by_f[f] != 0) begin
          rate_tenths = 1000 * results.miscorrect_by_f[f] / results.beyond_by_f[f];
          $display(
              "stk_ecc_tb: beyond capacity at f=%0d: %0d of %0d decoded to another codeword (%0d.%0d%%)",
              f, results.miscorrect_by_f[f], results.beyond_by_f[f], rate_tenths / 10,
              rate_tenths % 10);
        end
      end
      $display(
          "stk_ecc_tb: %0d resets, %0d first-cycle accesses, %0d loads (%0d early, %0d restarts, %0d words in flight at loads), longest run %0d",
          results.resets, results.first_cycle_accesses, results.loads, results.early_loads,
          results.restarts, results.in_flight_at_load, results.longest_run);

      // Every scenario must have run.
      for (int f = 0; f <= MAX_ERASURES; f++) begin
        for (int e = 0; 2 * e + f <= CHECK_SYMBOLS; e++) begin
          if (results.pair_count[f][e] == 0)
            results.fail($sformatf("no vector at e=%0d f=%0d", e, f));
        end
      end
      for (int f = 0; f < MAX_ERASURES; f++) begin
        if (results.poison_by_f[f] == 0)
          results.fail($sformatf("no poison recognized at f=%0d", f));
      end
      if (!results.kind_class_count.exists("d")) results.fail("degree-against-length case not run");
      if (!results.kind_class_count.exists("r")) results.fail("poison region not run");
      if (!results.kind_class_count.exists("b")) results.fail("beyond-capacity patterns not run");
      if (results.resets == 0) results.fail("no reset in mid-traffic");
      if (results.first_cycle_accesses == 0)
        results.fail("no access in the first cycle after reset");
      if (results.early_loads == 0 || results.in_flight_at_load == 0)
        results.fail("no load with words in flight");
      if (results.restarts == 0) results.fail("no load during a build");
      if (results.longest_run < 2 * stk_ecc_pkg::DEC_LATENCY) results.fail("no back-to-back run");
      if (results.checked != dec_total) results.fail("not every decoder vector was checked");
      if (results.encoder_checked != enc_total)
        results.fail("not every encoder vector was checked");

      ok = (results.failures == 0);
      if (ok) begin
        $display("PASS: stk_ecc_tb");
        $finish;
      end else begin
        $display("FAIL: stk_ecc_tb (%0d errors)", results.failures);
        $fatal(1, "FAIL: stk_ecc_tb");
      end
    endfunction
  endclass

endpackage
