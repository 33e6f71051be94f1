// ============================================================================
// tb_poison_rec.sv
// Poison record insert, remove, lookup and overflow against a model
// ============================================================================

module tb_poison_rec;

  import stk_pkg::*;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned MAX_READS = 64;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Only the test named on the command line runs and gets a clock
  bit selected;
  string test_name;

  always #5 if (selected) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- Device under test -----------------------------------------------------

  logic                        rd_issue;
  logic                        wr_issue;
  logic                        wr_poison;
  stk_line_loc_t               cmd_loc;
  logic                        rd_return;
  stk_line_loc_t               rd_return_loc;
  logic                        rd_hit;
  stk_ecc_evt_t                ecc_evt;
  logic                        overflow;
  logic          [COUNT_W-1:0] count;

  stk_poison_rec #(
      .DEPTH    (DEPTH),
      .MAX_READS(MAX_READS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_issue_i     (rd_issue),
      .wr_issue_i     (wr_issue),
      .wr_poison_i    (wr_poison),
      .cmd_loc_i      (cmd_loc),
      .rd_return_i    (rd_return),
      .rd_return_loc_i(rd_return_loc),
      .rd_hit_o       (rd_hit),
      .ecc_evt_i      (ecc_evt),
      .overflow_o     (overflow),
      .count_o        (count)
  );

  // ---- Model -----------------------------------------------------------------
  // A set of at most DEPTH lines. In one cycle the column write is applied
  // before the scrub insert, and free places are those held before the cycle.

  class record_model;
    bit            lines          [stk_line_loc_t];
    bit            hits           [             $];
    stk_line_loc_t hit_locs       [             $];
    bit            overflow;
    int unsigned   errors;
    int unsigned   inserts;
    int unsigned   removes;
    int unsigned   lookups;
    int unsigned   read_hits;
    int unsigned   lost;
    int unsigned   double_inserts;

    function new();
      errors = 0;
      inserts = 0;
      removes = 0;
      lookups = 0;
      read_hits = 0;
      lost = 0;
      double_inserts = 0;
      clear();
    endfunction

    function void clear();
      lines.delete();
      hits.delete();
      hit_locs.delete();
      overflow = 1'b0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function void clock(bit rd, bit wr, bit poison, stk_line_loc_t loc, bit pop, stk_ecc_evt_t evt);
      int unsigned free_before;
      bit          wr_takes;
      bit          scrub_wants;
      free_before = DEPTH - lines.size();

      if (rd) begin
        hits.push_back(lines.exists(loc));
        hit_locs.push_back(loc);
        lookups++;
      end
      if (pop) begin
        void'(hits.pop_front());
        void'(hit_locs.pop_front());
      end

      wr_takes = wr && poison && !lines.exists(loc);
      scrub_wants = evt.valid && evt.scrub && !evt.missing && !evt.record
                  && evt.status.ecc_class inside {ECC_POISON, ECC_UNCORRECTABLE}
                  && !lines.exists(evt.loc) && !(wr_takes && evt.loc == loc);
      if (wr_takes && scrub_wants) double_inserts++;

      if (wr && !poison && lines.exists(loc)) begin
        lines.delete(loc);
        removes++;
      end
      if (wr_takes) begin
        if (free_before > 0) begin
          lines[loc] = 1'b1;
          inserts++;
        end else begin
          overflow = 1'b1;
          lost++;
        end
      end
      if (scrub_wants) begin
        if (free_before > (wr_takes ? 1 : 0)) begin
          lines[evt.loc] = 1'b1;
          inserts++;
        end else begin
          overflow = 1'b1;
          lost++;
        end
      end
    endfunction
  endclass

  record_model   model;

  // ---- Stimulus --------------------------------------------------------------

  stk_line_loc_t pool  [];

  function automatic stk_line_loc_t pick_loc();
    return pool[$urandom_range(pool.size()-1, 0)];
  endfunction

  // Column commands reach the record one cycle after they issue
  logic          last_rd;
  logic          last_wr;
  logic          last_poison;
  stk_line_loc_t last_loc;

  task automatic apply_reset();
    rst_n = 1'b0;
    rd_issue = 1'b0;
    wr_issue = 1'b0;
    wr_poison = 1'b0;
    cmd_loc = '0;
    rd_return = 1'b0;
    rd_return_loc = '0;
    ecc_evt = '0;
    repeat (2) @(negedge clk);
    model.clear();
    last_rd = 1'b0;
    last_wr = 1'b0;
    last_poison = 1'b0;
    last_loc = '0;
    rst_n = 1'b1;
  endtask

  task automatic step(int unsigned cmd_pct, int unsigned poison_pct, int unsigned scrub_pct);
    bit expected_hit;
    rd_issue  = 1'b0;
    wr_issue  = 1'b0;
    wr_poison = 1'b0;
    ecc_evt   = '0;
    cmd_loc   = pick_loc();
    if ($urandom_range(99, 0) < cmd_pct) begin
      if ($urandom_range(1, 0) == 0 && model.hits.size() < MAX_READS - 2) begin
        rd_issue = 1'b1;
      end else begin
        wr_issue  = 1'b1;
        wr_poison = $urandom_range(99, 0) < poison_pct;
      end
    end

    // Returns in issue order, never in the cycle of their own issue
    rd_return = model.hits.size() != 0 && $urandom_range(99, 0) < 45;
    expected_hit = rd_return ? model.hits[0] : 1'b0;
    rd_return_loc = rd_return ? model.hit_locs[0] : '0;

    if ($urandom_range(99, 0) < scrub_pct) begin
      ecc_evt.valid = 1'b1;
      ecc_evt.scrub = $urandom_range(3, 0) != 0;
      ecc_evt.missing = $urandom_range(9, 0) == 0;
      ecc_evt.record = $urandom_range(9, 0) == 0;
      ecc_evt.status.ecc_class = stk_ecc_class_e'($urandom_range(3, 0));
      ecc_evt.loc = pick_loc();
      // A scrub blocks every write to its own line, so the two never meet
      if (last_wr && ecc_evt.loc == last_loc) ecc_evt.valid = 1'b0;
    end

    if (rd_return && rd_hit !== expected_hit) begin
      model.error($sformatf("read hit %0b, expected %0b", rd_hit, expected_hit));
    end
    if (rd_return && expected_hit) model.read_hits++;

    @(negedge clk);
    model.clock(last_rd, last_wr, last_poison, last_loc, rd_return, ecc_evt);
    last_rd = rd_issue;
    last_wr = wr_issue;
    last_poison = wr_poison;
    last_loc = cmd_loc;
    if (32'(count) != model.lines.size()) begin
      model.error($sformatf("%0d lines held, model %0d", count, model.lines.size()));
    end
    if (overflow !== model.overflow) begin
      model.error($sformatf("overflow %0b, model %0b", overflow, model.overflow));
    end
  endtask

  // ---- Sequence --------------------------------------------------------------

  task automatic run();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    apply_reset();

    for (int phase = 0; phase < 6; phase++) begin
      // Pools below and above the directory size
      int unsigned pool_size = (phase < 3) ? 12 : 40;
      pool = new[pool_size];
      foreach (pool[i]) pool[i] = stk_line_loc_t'({$urandom(), $urandom()});
      for (int k = 0; k < CYCLES / 6; k++) begin
        step($urandom_range(100, 30), (phase % 3 == 0) ? 50 : 20, 30);
      end
      // Reset under traffic, then a command in the first cycle after it
      if (phase == 2 || phase == 4) begin
        apply_reset();
      end
    end

    if (model.inserts == 0 || model.removes == 0 || model.read_hits == 0 || model.lost == 0
        || model.double_inserts == 0) begin
      model.error($sformatf(
                  "weak stimulus: %0d inserts, %0d removes, %0d read hits, %0d lost, %0d double",
                  model.inserts,
                  model.removes,
                  model.read_hits,
                  model.lost,
                  model.double_inserts
                  ));
    end
    $display(
        "tb_poison_rec: seed %0d, %0d inserts, %0d removes, %0d lookups, %0d hits, %0d lost, %0d errors",
        seed, model.inserts, model.removes, model.lookups, model.read_hits, model.lost,
        model.errors);
    if (model.errors != 0) begin
      $display("FAIL tb_poison_rec");
      $fatal(1);
    end
    $display("PASS tb_poison_rec");
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == "record");
    if (selected) run();
  end

endmodule
