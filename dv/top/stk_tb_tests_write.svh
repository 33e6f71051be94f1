// ============================================================================
// stk_tb_tests_write.svh
// Write trackers of one port held full
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

// Single full line of tenant 0 on port 0, write n of a phase. The lines
// cover every channel, bank group and bank, and the IDs repeat every 16
// writes, so that B order per ID is checked as well.
function stk_tb_axi_txn tracker_write(int unsigned phase, int unsigned n);
  return make(
      0,
      1,
      0,
      line_at(
          0, n % 4, (n / 4) % 4, (n / 16) % 4, 8 * phase + n / 64, 0
      ),
      0,
      0,
      8'(n % 16)
  );
endfunction

// Waits until the port has taken count AWs or limit cycles have passed
task wait_aw_taken(stk_tb_axi_txn writes[$], int unsigned count, int unsigned limit);
  for (int i = 0; i < int'(limit); i++) begin
    if (int'(writes.size()) - int'(env.axi[0].aw_queue.size()) >= int'(count)) break;
    @(env.clock.tick);
  end
endtask

function int unsigned aw_taken(stk_tb_axi_txn writes[$]);
  return writes.size() - env.axi[0].aw_queue.size();
endfunction

// Reads every line back from port 1 and compares it with the data written
task read_back(stk_tb_axi_txn writes[$], string what);
  stk_tb_axi_txn reads[$];
  foreach (writes[i]) begin
    reads.push_back(make(1, 0, 0, writes[i].lines[0].line, 0, 0, 8'(i % 8)));
    env.axi[1].push(reads[$]);
  end
  foreach (reads[i]) begin
    wait_done(reads[i]);
    expect_rresp(reads[i], RESP_OKAY, what);
    if (reads[i].rdata.size() != 1 || reads[i].rdata[0] !== writes[i].wdata[0]) begin
      stk_tb_log::error($sformatf(
                        "%s: line 0x%0h read back differs from write %0d (%s)",
                        what,
                        writes[i].lines[0].line,
                        i,
                        writes[i].text()
                        ));
    end
  end
endtask

// ---- Write trackers held full --------------------------------------------------
// Every port keeps 64 writes outstanding, and an AW is accepted only while a
// write tracker is free (interface specification, sections 1 and 4.2).
//
// Phase 1 holds W, so no write can be admitted and none can have its B
// queued. Exactly 64 AWs must be taken, and the 65th must wait on AW for the
// whole hold. Once W runs, the W beats of the 64 must be taken while the 65th
// AW still waits, and the 65th may be taken only after one of the 64 has all
// its data and at most 16 cycles after the first B.
//
// Phase 2 holds BREADY low with W running. At least 64 AWs must be taken and
// every W beat of them, B must be presented, and AW must then stall. A write
// stops being outstanding once its B is queued, and ready B responses wait in
// a two-entry queue (AXI Host Port datasheet, section 8), so at most 66 AWs
// may be taken.
//
// Every write must then end with one OKAY B, in AW order per ID, and every
// line must read back with the data written.

localparam int unsigned TRACKER_HOLD = 2000;

task write_trackers_full();
  stk_tb_axi_txn held    [$];
  stk_tb_axi_txn stalled [$];
  stk_tb_axi_txn extra;
  longint        first_w;
  longint        first_b;
  int unsigned   taken;
  int unsigned   presented;

  env.bring_up();
  set_backpressure(100, 0);

  // ---- Phase 1: W held -------------------------------------------------------------
  env.axi[0].hold_w = 1;
  for (int n = 0; n <= int'(WRITE_TRACKERS); n++) begin
    held.push_back(tracker_write(0, n));
    env.axi[0].push(held[$]);
  end
  extra = held[WRITE_TRACKERS];
  wait_aw_taken(held, WRITE_TRACKERS, 4000);
  if (aw_taken(held) < WRITE_TRACKERS) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: %0d of %0d AWs taken with W held",
                      aw_taken(held),
                      WRITE_TRACKERS
                      ));
  end

  presented = 0;
  for (int i = 0; i < int'(TRACKER_HOLD); i++) begin
    @(env.clock.tick);
    if (env.axi[0].req.aw_valid && !env.axi[0].last_rsp.aw_ready) presented++;
  end
  if (extra.t_addr >= 0 || aw_taken(held) != WRITE_TRACKERS) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: %0d AWs taken with W held, expected exactly %0d",
                      aw_taken(held),
                      WRITE_TRACKERS
                      ));
  end
  if (presented < TRACKER_HOLD - 1) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: AW %0d presented and refused in only %0d of %0d cycles",
                      WRITE_TRACKERS + 1,
                      presented,
                      TRACKER_HOLD
                      ));
  end
  foreach (held[i]) begin
    if (held[i].done) stk_tb_log::error({"write_trackers_full: B with W held for ", held[i].text()});
  end
  stk_tb_log::info($sformatf(
                   "write_trackers_full: %0d AWs taken with W held, AW %0d refused for %0d cycles",
                   aw_taken(held),
                   WRITE_TRACKERS + 1,
                   presented
                   ));

  env.axi[0].hold_w = 0;
  foreach (held[i]) wait_done(held[i]);
  first_w = -1;
  first_b = -1;
  for (int i = 0; i < int'(WRITE_TRACKERS); i++) begin
    if (first_w < 0 || held[i].t_w_last < first_w) first_w = held[i].t_w_last;
    if (first_b < 0 || held[i].t_b < first_b) first_b = held[i].t_b;
  end
  if (extra.t_addr <= first_w) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: AW %0d taken in cycle %0d, before any held write had its data (cycle %0d)",
                      WRITE_TRACKERS + 1,
                      extra.t_addr,
                      first_w
                      ));
  end
  if (extra.t_addr > first_b + 16) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: AW %0d taken in cycle %0d, more than 16 cycles after the first B (cycle %0d)",
                      WRITE_TRACKERS + 1,
                      extra.t_addr,
                      first_b
                      ));
  end
  foreach (held[i]) begin
    if (held[i].bresp != RESP_OKAY)
      stk_tb_log::error({"write_trackers_full: BRESP not OKAY for ", held[i].text()});
  end
  stk_tb_log::info($sformatf(
                   "write_trackers_full: first W beat taken in cycle %0d, AW %0d in cycle %0d, first B in cycle %0d",
                   first_w,
                   WRITE_TRACKERS + 1,
                   extra.t_addr,
                   first_b
                   ));

  // ---- Phase 2: BREADY held low ----------------------------------------------------
  env.axi[0].b_ready_percent = 0;
  for (int n = 0; n < int'(WRITE_TRACKERS) + 6; n++) begin
    stalled.push_back(tracker_write(1, n));
    env.axi[0].push(stalled[$]);
  end
  wait_aw_taken(stalled, WRITE_TRACKERS, 4000);
  env.clock.wait_cycles(TRACKER_HOLD);
  taken = aw_taken(stalled);
  if (taken < WRITE_TRACKERS || taken > WRITE_TRACKERS + 2) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: %0d AWs taken with BREADY low, expected %0d to %0d",
                      taken,
                      WRITE_TRACKERS,
                      WRITE_TRACKERS + 2
                      ));
  end
  if (env.axi[0].w_queue.size() != 0) begin
    stk_tb_log::error($sformatf(
                      "write_trackers_full: W stalled with BREADY low, %0d writes short of data",
                      env.axi[0].w_queue.size()
                      ));
  end
  if (!env.axi[0].last_rsp.b_valid)
    stk_tb_log::error("write_trackers_full: no B presented with BREADY low");
  foreach (stalled[i]) begin
    if (stalled[i].done)
      stk_tb_log::error({"write_trackers_full: B taken with BREADY low for ", stalled[i].text()});
  end
  stk_tb_log::info($sformatf("write_trackers_full: %0d AWs taken with BREADY low", taken));

  env.axi[0].b_ready_percent = 100;
  foreach (stalled[i]) wait_done(stalled[i]);
  foreach (stalled[i]) begin
    if (stalled[i].bresp != RESP_OKAY)
      stk_tb_log::error({"write_trackers_full: BRESP not OKAY for ", stalled[i].text()});
  end

  // ---- Read back -------------------------------------------------------------------
  read_back(held, "write_trackers_full W held");
  read_back(stalled, "write_trackers_full BREADY low");
  env.quiesce();
endtask
