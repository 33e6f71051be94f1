// ============================================================================
// tb_rfm_stack.svh
// Stack model with row and victim bound checks
// ============================================================================

// ---- Records ------------------------------------------------------------------
// A victim record counts the ACTs of its neighbours since the victim's last
// refresh, by the neighbour's offset (-2, -1, +1, +2), and its disturbance
// with the radius in force at each ACT. An aggressor record counts a row's
// own ACTs since its last DRFM.

typedef struct packed {
  longint          ref_stamp;
  int unsigned     clears_before;
  longint unsigned acts_base;
  int unsigned     disturbance;
  int unsigned     below_2;
  int unsigned     below_1;
  int unsigned     above_1;
  int unsigned     above_2;
} victim_t;

typedef struct packed {
  longint          ref_stamp;
  int unsigned     clears_before;
  longint unsigned acts_base;
  longint unsigned count;
} aggressor_t;

class stack_bank;
  longint unsigned refresh_number;
  longint unsigned act_total;
  int unsigned     clear_count;
  longint          clear_stamp[$];
  longint unsigned clear_acts [$];
  longint          taint_stamp;
  bit              taint_pending;

  function new(longint unsigned first_refresh);
    refresh_number = first_refresh;
    act_total      = 0;
    clear_count    = 0;
    taint_stamp    = 0;
    taint_pending  = 1'b0;
  endfunction

  // Clears up to and including a stamp, and the bank's ACTs at the last one
  function void context_at(longint stamp, output int unsigned clears, output longint unsigned acts);
    int low = 0;
    int high = clear_stamp.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (clear_stamp[middle] <= stamp) low = middle + 1;
      else high = middle;
    end
    clears = low;
    acts   = (low > 0) ? clear_acts[low-1] : 0;
  endfunction
endclass

class rfm_stack;
  stack_bank       banks          [NUM_CH*NUM_BK];
  int unsigned     raa            [NUM_CH*NUM_BK];
  int unsigned     limit          [NUM_CH*NUM_BK];
  victim_t         victims        [longint];
  aggressor_t      aggressors     [longint];
  longint          slice_stamp    [longint];
  int unsigned     window_log2;

  // The refresh order changes with window_log2_o. Each order in force is
  // an epoch, and the slices of each are kept apart.
  longint          epoch_start    [$];
  int unsigned     epoch_log2     [$];
  int unsigned     radius;

  // BLAST_RADIUS from the cycle it is in force
  longint          radius_stamp   [$];
  int unsigned     radius_value   [$];

  // Resets and TRACK_WINDOW writes, each a restart of every window
  longint          restart_stamp  [$];

  // Banks whose channel ignores the hold on purpose. Their refused ACTs and
  // ACTs past RAA_MMT are counted apart, as the directed case expects them.
  bit              disobeying     [NUM_CH*NUM_BK];
  longint unsigned expected_violations;
  longint          global_taint;
  longint          aggressor_base;
  bit              was_enabled;

  // TRACK_THRESHOLD and TRACK_SLACK from the cycle they are in force
  longint          bound_stamp    [$];
  int unsigned     bound_threshold[$];
  int unsigned     bound_slack    [$];

  // Results
  int unsigned     errors;
  int unsigned     raa_errors;
  int unsigned     clear_errors;
  int unsigned     row_errors;
  int unsigned     victim_errors;
  longint unsigned checks;
  longint unsigned victim_checks;
  longint unsigned row_checks;
  longint unsigned skipped;
  real             worst_victim_ratio;
  real             worst_row_ratio;
  longint unsigned worst_disturbance;
  string           first_errors   [$];

  function new();
    foreach (banks[g]) begin
      banks[g] = new($urandom_range(32767, 0));
      raa[g]        = 0;
      limit[g]      = 192;
      disobeying[g] = 1'b0;
    end
    expected_violations = 0;
    clear_errors        = 0;
    window_log2        = 13;
    radius             = 1;
    global_taint       = 0;
    aggressor_base     = 0;
    was_enabled        = 1'b1;
    errors             = 0;
    raa_errors         = 0;
    row_errors         = 0;
    victim_errors      = 0;
    checks             = 0;
    victim_checks      = 0;
    row_checks         = 0;
    skipped            = 0;
    worst_victim_ratio = 0.0;
    worst_row_ratio    = 0.0;
    worst_disturbance  = 0;
    epoch_start.push_back(0);
    epoch_log2.push_back(13);
    radius_stamp.push_back(0);
    radius_value.push_back(1);
    bound_stamp.push_back(0);
    bound_threshold.push_back(1024);
    bound_slack.push_back(64);
  endfunction

  function void fail(string message);
    errors++;
    if (first_errors.size() < 20) first_errors.push_back(message);
  endfunction

  static function longint key_of(int unsigned g, int unsigned row);
    return (longint'(g) << 16) | longint'(row);
  endfunction

  // ---- Settings that the bound depends on ------------------------------------

  function void note_bounds(longint stamp, int unsigned threshold, int unsigned slack);
    if (threshold == bound_threshold[$] && slack == bound_slack[$]) return;
    bound_stamp.push_back(stamp);
    bound_threshold.push_back(threshold);
    bound_slack.push_back(slack);
  endfunction

  // Largest T + S in force since a stamp, T and S taken apart
  function int unsigned largest_ts(longint stamp);
    int unsigned t = 0;
    int unsigned s = 0;
    for (int i = bound_stamp.size() - 1; i >= 0; i--) begin
      if (bound_threshold[i] > t) t = bound_threshold[i];
      if (bound_slack[i] > s) s = bound_slack[i];
      if (bound_stamp[i] <= stamp) break;
    end
    return t + s;
  endfunction

  // Largest BLAST_RADIUS in force since a stamp
  function int unsigned largest_radius(longint stamp);
    int unsigned largest = 0;
    for (int i = radius_stamp.size() - 1; i >= 0; i--) begin
      if (radius_value[i] > largest) largest = radius_value[i];
      if (radius_stamp[i] <= stamp) break;
    end
    return largest;
  endfunction

  // Resets and TRACK_WINDOW writes after a stamp
  function int unsigned restarts_since(longint stamp);
    int unsigned count = 0;
    for (int i = restart_stamp.size() - 1; i >= 0 && restart_stamp[i] > stamp; i--) count++;
    return count;
  endfunction

  function void note_restart(longint stamp);
    restart_stamp.push_back(stamp);
  endfunction

  // Outputs that set the stack's refresh order and DRFM radius
  function void note_outputs(longint stamp, int unsigned new_window_log2, int unsigned new_radius);
    if (new_window_log2 != window_log2) begin
      window_log2 = new_window_log2;
      epoch_start.push_back(stamp);
      epoch_log2.push_back(new_window_log2);
    end
    if (new_radius != radius) begin
      radius = new_radius;
      radius_stamp.push_back(stamp);
      radius_value.push_back(new_radius);
    end
  endfunction

  // The bound holds only while CTRL.ENABLE is set. A victim refreshed before
  // ENABLE was last set again is not checked, and the hold needs two cycles
  // to follow the set.
  function void note_enable(longint stamp, bit enabled);
    if (enabled && !was_enabled) global_taint = stamp + 2;
    was_enabled = enabled;
  endfunction

  // A saturated count or estimate voids the bound of its bank until the next
  // clear
  function void note_saturation(int unsigned g);
    banks[g].taint_pending = 1'b1;
  endfunction

  // A directed case broke the three-cycle rule in this bank
  function void note_spacing_break(int unsigned g, longint stamp);
    banks[g].taint_stamp = stamp + 3;
  endfunction

  // Every row's own count starts again. The caller makes sure that every
  // bank's table was cleared after the last taint and before the stamp, so
  // the row bound holds from the stamp on.
  function void rebase_aggressors(longint stamp);
    aggressors.delete();
    aggressor_base = stamp;
  endfunction

  // ---- Unit clears ----------------------------------------------------------

  function void note_clear(int unsigned g, longint stamp);
    stack_bank k = banks[g];
    k.clear_count++;
    k.clear_stamp.push_back(stamp);
    k.clear_acts.push_back(k.act_total);
    if (k.taint_pending) begin
      k.taint_pending = 1'b0;
      k.taint_stamp   = stamp;
    end
  endfunction

  function void note_unit_reset(longint stamp);
    foreach (banks[g]) note_clear(g, stamp);
    note_restart(stamp);
  endfunction

  // ---- Records --------------------------------------------------------------

  function victim_t fresh_victim(int unsigned g, longint stamp);
    victim_t record = '0;
    record.ref_stamp = stamp;
    banks[g].context_at(stamp, record.clears_before, record.acts_base);
    return record;
  endfunction

  function aggressor_t fresh_aggressor(int unsigned g, longint stamp);
    aggressor_t record = '0;
    record.ref_stamp = stamp;
    banks[g].context_at(stamp, record.clears_before, record.acts_base);
    return record;
  endfunction

  static function longint slice_key(int unsigned epoch, int unsigned g, longint unsigned slice);
    return (longint'(epoch) << 40) | (longint'(g) << 16) | longint'(slice);
  endfunction

  // Last refresh of a row by the refresh order, over the epochs since the
  // record's own refresh
  function longint last_refresh(int unsigned g, int unsigned row, longint since);
    longint latest = -1;
    for (int e = epoch_start.size() - 1; e >= 0; e--) begin
      longint key = slice_key(e, g, row >> (ROW_W - epoch_log2[e]));
      if (slice_stamp.exists(key) && slice_stamp[key] > latest) latest = slice_stamp[key];
      if (epoch_start[e] <= since) break;
    end
    return latest;
  endfunction

  function victim_t victim(int unsigned g, int unsigned row);
    longint  key = key_of(g, row);
    longint  refreshed;
    victim_t record;
    if (victims.exists(key)) record = victims[key];
    else record = fresh_victim(g, 0);
    refreshed = last_refresh(g, row, record.ref_stamp);
    if (refreshed > record.ref_stamp) record = fresh_victim(g, refreshed);
    return record;
  endfunction

  function bit checkable(int unsigned g, longint stamp, bit enabled);
    return enabled && stamp >= global_taint && stamp >= banks[g].taint_stamp &&
        !banks[g].taint_pending;
  endfunction

  function longint unsigned row_bound(int unsigned g, longint stamp, int unsigned clears_before,
                                      longint unsigned acts_base);
    longint unsigned clears = banks[g].clear_count - clears_before;
    longint unsigned acts = banks[g].act_total - acts_base;
    return (clears + 1) * largest_ts(stamp) + acts / NUM_ENTRIES;
  endfunction

  // ---- Commands ---------------------------------------------------------------

  function void refresh(int unsigned g, longint stamp, int unsigned ref_dec, int unsigned mmt);
    stack_bank k = banks[g];
    longint unsigned slice = k.refresh_number % (longint'(1) << window_log2);
    k.refresh_number++;
    slice_stamp[slice_key(epoch_start.size() - 1, g, slice)] = stamp;
    raa[g] = (raa[g] > ref_dec) ? raa[g] - ref_dec : 0;
    if (raa[g] == 0) limit[g] = mmt;
  endfunction

  function void rfm(int unsigned g, int unsigned rfm_dec, int unsigned mmt);
    raa[g] = (raa[g] > rfm_dec) ? raa[g] - rfm_dec : 0;
    if (raa[g] == 0) limit[g] = mmt;
  endfunction

  function void drfm(int unsigned g, int unsigned row, longint stamp);
    for (int d = -2; d <= 2; d++) begin
      int v = int'(row) + d;
      if (d == 0 || d > int'(radius) || -d > int'(radius) || v < 0 || v >= ROW_COUNT) continue;
      victims[key_of(g, v)] = fresh_victim(g, stamp);
    end
    aggressors[key_of(g, row)] = fresh_aggressor(g, stamp);
  endfunction

  function void note_mmt(int unsigned mmt);
    foreach (raa[g]) begin
      if (raa[g] == 0 || mmt > limit[g]) limit[g] = mmt;
    end
  endfunction

  // An ACT: the stack's RAA rule, then the row and victim bounds
  function void act(int unsigned g, int unsigned row, longint stamp, bit enabled, int unsigned mmt,
                    string where);
    stack_bank  k = banks[g];
    aggressor_t own;
    longint     own_key = key_of(g, row);

    checks++;
    if (raa[g] == 0) limit[g] = mmt;

    // The stack's own limit: the ACT is refused and changes nothing
    if (raa[g] >= RAA_STACK_LIMIT) begin
      if (disobeying[g]) begin
        expected_violations++;
      end else begin
        raa_errors++;
        fail($sformatf("%s: stack refuses ACT to channel %0d bank %0d at its count %0d (RAA_STACK_LIMIT %0d)",
                       where, g / NUM_BK, g % NUM_BK, raa[g], RAA_STACK_LIMIT));
      end
      return;
    end

    // The stricter rule: below the largest RAA_MMT since the count was zero
    if (raa[g] >= limit[g]) begin
      if (disobeying[g]) begin
        expected_violations++;
      end else begin
        raa_errors++;
        fail($sformatf("%s: ACT to channel %0d bank %0d finds the stack's count %0d at or above RAA_MMT %0d",
                       where, g / NUM_BK, g % NUM_BK, raa[g], limit[g]));
      end
    end
    raa[g]++;
    k.act_total++;

    // The row's own ACTs since its last DRFM
    own = aggressors.exists(own_key) ? aggressors[own_key] : fresh_aggressor(g, aggressor_base);
    own.count++;
    if (checkable(g, own.ref_stamp, enabled)) begin
      longint unsigned bound = row_bound(g, own.ref_stamp, own.clears_before, own.acts_base);
      real ratio = real'(own.count) / real'(bound);
      row_checks++;
      if (ratio > worst_row_ratio) worst_row_ratio = ratio;
      if (own.count > bound) begin
        row_errors++;
        fail($sformatf(
             "%s: row bound, channel %0d bank %0d row %0d took %0d ACTs since its last DRFM, bound %0d",
             where, g / NUM_BK, g % NUM_BK, row, own.count, bound));
      end
    end else begin
      skipped++;
    end
    aggressors[own_key] = own;

    // Victims within two rows
    for (int d = -2; d <= 2; d++) begin
      int              v = int'(row) + d;
      victim_t         record;
      longint unsigned from_row;
      longint unsigned disturbance;
      if (d == 0 || v < 0 || v >= ROW_COUNT) continue;
      record = victim(g, v);
      case (d)
        -2: begin record.above_2++; from_row = record.above_2; end
        -1: begin record.above_1++; from_row = record.above_1; end
        1: begin record.below_1++; from_row = record.below_1; end
        default: begin record.below_2++; from_row = record.below_2; end
      endcase
      if (d <= int'(radius) && -d <= int'(radius)) record.disturbance++;
      victims[key_of(g, v)] = record;
      if (d > int'(radius) || -d > int'(radius)) continue;
      disturbance = record.disturbance;
      if (disturbance > worst_disturbance) worst_disturbance = disturbance;
      if (checkable(g, record.ref_stamp, enabled)) begin
        longint unsigned bound = row_bound(g, record.ref_stamp, record.clears_before,
                                           record.acts_base);
        int unsigned     widest = largest_radius(record.ref_stamp);
        longint unsigned clears = k.clear_count - record.clears_before;
        int unsigned     restarts = restarts_since(record.ref_stamp);
        real ratio = real'(disturbance) / real'(2 * widest * bound);
        victim_checks++;
        if (ratio > worst_victim_ratio) worst_victim_ratio = ratio;
        if (clears > 1 + 2 * restarts) begin
          clear_errors++;
          fail($sformatf(
               "%s: channel %0d bank %0d victim %0d saw %0d clears since its refresh, %0d restarts allow %0d",
               where, g / NUM_BK, g % NUM_BK, v, clears, restarts, 1 + 2 * restarts));
        end
        if (from_row > bound) begin
          row_errors++;
          fail($sformatf(
               "%s: row bound, channel %0d bank %0d row %0d gave victim %0d %0d ACTs, bound %0d",
               where, g / NUM_BK, g % NUM_BK, row, v, from_row, bound));
        end
        if (disturbance > 2 * widest * bound) begin
          victim_errors++;
          fail($sformatf(
               "%s: victim bound, channel %0d bank %0d victim %0d disturbed %0d times, bound %0d",
               where, g / NUM_BK, g % NUM_BK, v, disturbance, 2 * widest * bound));
        end
      end
    end
  endfunction

endclass
