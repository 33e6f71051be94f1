// ============================================================================
// stk_port_release.svh
// Input rules of stk_port_release in the gate comparison
// ============================================================================

// The release reads tracker and slot state without reset, so a read is
// handled as the AXI port handles it (AXI host port datasheet, sections 6.4
// and 7). An AR is taken only while a tracker is free and its ID carries no
// read of another tenant. Bursts are split one at a time, each tenant's in
// acceptance order, into lines of the beats of an INCR or FIXED burst, and
// each line takes the lowest free response slot. A line is granted by one
// channel or refused once, a granted line lands once, and arrived_i and
// decerr_i follow the response buffer. The AR and R ready rates are drawn
// every 100 cycles. admit_slot_i holds channel 0 at the top.

localparam int Trackers = 1 << $bits(rtl_alloc_index_o);
localparam int Slots = $bits(arrived_i);
localparam int SlotBits = $bits(link_slot_i);
localparam int Channels = $bits(admit_i);
localparam int ReadIds = 4;

logic [Trackers-1:0] trk_live = '0;
logic [Trackers-1:0] trk_waiting = '0;
logic [$bits(alloc_id_i)-1:0] trk_id[Trackers];
logic [$bits(alloc_tenant_i)-1:0] trk_tenant[Trackers];
logic [$bits(alloc_beats_i)-1:0] trk_beats[Trackers];
logic [$bits(alloc_beats_i)-1:0] trk_sent[Trackers];
logic [$bits(link_beats_i)-1:0] trk_line[Trackers];
logic [$bits(link_beats_i)-1:0] trk_first[Trackers];
int trk_order[Trackers];
int accepted = 0;

logic split_busy = 1'b0;
logic split_first;
logic [$bits(link_tracker_i)-1:0] split_trk;
logic [$bits(alloc_beats_i)-1:0] split_left;
logic [$bits(link_beats_i)-1:0] split_line;

logic [Slots-1:0] slot_used = '0;
logic [Slots-1:0] slot_pending = '0;
logic [Slots-1:0] slot_granted = '0;
logic [Slots-1:0] slot_arrived = '0;
logic [Slots-1:0] slot_decerr = '0;
logic [$bits(link_tracker_i)-1:0] slot_owner[Slots];

logic [$bits(link_beats_i)-1:0] new_line;
logic [$bits(link_beats_i)-1:0] new_first;
int rule_cycle = 0;
int ar_rate;
int ready_rate;

initial begin
  if (Slots != 1 << SlotBits || $bits(decerr_i) != Slots || $bits(admit_slot_i) != Channels * SlotBits
      || $bits(link_tracker_i) != $bits(rtl_alloc_index_o) || $bits(link_beats_i) < 7) begin
    $display("FAIL: gate stk_port_release (port widths differ from the input rules)");
    $finish;
  end
end

function automatic bit chance(input int percent);
  return $unsigned($random(seed)) % 100 < percent;
endfunction

function automatic bit oldest_of_tenant(input int tracker);
  for (int other = 0; other < Trackers; other++) begin
    if (trk_waiting[other] && trk_tenant[other] == trk_tenant[tracker] &&
        trk_order[other] < trk_order[tracker]) return 1'b0;
  end
  return 1'b1;
endfunction

// Uniform pick among the candidates, -1 without one
function automatic int pick(input logic [31:0] candidates, input int count);
  int found = 0;
  int chosen = -1;
  for (int i = 0; i < count; i++) begin
    if (candidates[i]) begin
      found++;
      if ($unsigned($random(seed)) % found == 0) chosen = i;
    end
  end
  return chosen;
endfunction

task automatic constrain_inputs;
  int chosen;
  int size;
  logic [31:0] candidates;
  logic [Slots-1:0] claimed;

  // Traffic phase
  if (rule_cycle % 100 == 0) begin
    ar_rate = 2 + $unsigned($random(seed)) % 30;
    ready_rate = 30 + $unsigned($random(seed)) % 71;
  end
  rule_cycle++;
  r_ready_i = chance(ready_rate);

  // AR
  alloc_id_i = $unsigned($random(seed)) % ReadIds;
  chosen = -1;
  for (int i = 0; i < Trackers; i++) if (trk_live[i] && trk_id[i] == alloc_id_i) chosen = i;
  if (chosen >= 0 && $unsigned($random(seed)) % 8 != 0) alloc_tenant_i = trk_tenant[chosen];
  case ($unsigned($random(seed)) % 32)
    0: begin
      alloc_beats_i = 1 + $unsigned($random(seed)) % 64;
      new_line = 1;
      new_first = 1;
    end
    1, 2, 3: begin
      alloc_beats_i = 1 + $unsigned($random(seed)) % 16;
      new_line = 1;
      new_first = 1;
    end
    default: begin
      alloc_beats_i = 1 + $unsigned($random(seed)) % 8;
      size = ($unsigned($random(seed)) % 4 == 0) ? $unsigned($random(seed)) % 7
                                                  : 6 - $unsigned($random(seed)) % 4;
      new_line = 64 >> size;
      new_first = new_line - $unsigned($random(seed)) % new_line;
    end
  endcase
  alloc_i = chance(ar_rate);
  if (alloc_i && (rtl_alloc_avail_o !== 1'b1 ||
                  (chosen >= 0 && alloc_tenant_i != trk_tenant[chosen]))) begin
    alloc_i = 1'b0;
    refused++;
  end

  // Splitter, oldest waiting burst of a tenant first
  if (!split_busy) begin
    candidates = '0;
    for (int i = 0; i < Trackers; i++) candidates[i] = trk_waiting[i] && oldest_of_tenant(i);
    chosen = pick(candidates, Trackers);
    if (chosen >= 0) begin
      split_busy = 1'b1;
      split_first = 1'b1;
      split_trk = chosen;
      split_left = trk_beats[chosen];
      split_line = trk_first[chosen];
      trk_waiting[chosen] = 1'b0;
    end
  end
  link_i = 1'b0;
  if (split_busy) begin
    chosen = -1;
    for (int i = Slots - 1; i >= 0; i--) if (!slot_used[i]) chosen = i;
    link_i = chance(80);
    if (link_i && chosen < 0) begin
      link_i = 1'b0;
      refused++;
    end
    if (link_i) begin
      link_slot_i = chosen;
      link_tracker_i = split_trk;
      link_first_i = split_first;
      link_beats_i = (split_left < split_line) ? split_left : split_line;
      link_last_i = split_left == link_beats_i;
    end
  end

  // Grants, refusals and landings
  claimed = '0;
  for (int channel = 0; channel < Channels; channel++) begin
    chosen = pick(32'(slot_pending & ~claimed), Slots);
    admit_i[channel] = chosen >= 0 && chance(40);
    if (admit_i[channel]) begin
      admit_slot_i[(Channels-1-channel)*SlotBits+:SlotBits] = chosen;
      claimed[chosen] = 1'b1;
    end
  end
  chosen = pick(32'(slot_pending & ~claimed), Slots);
  arrive_b_i = chosen >= 0 && chance(4);
  if (arrive_b_i) arrive_b_slot_i = chosen;
  chosen = pick(32'(slot_granted & ~slot_arrived), Slots);
  arrive_a_i = chosen >= 0 && chance(60);
  if (arrive_a_i) arrive_a_slot_i = chosen;
  arrived_i = slot_arrived;
  decerr_i = slot_decerr;
endtask

task automatic observe;
  int tracker;

  if (alloc_i) begin
    tracker = rtl_alloc_index_o;
    trk_live[tracker] = 1'b1;
    trk_waiting[tracker] = 1'b1;
    trk_id[tracker] = alloc_id_i;
    trk_tenant[tracker] = alloc_tenant_i;
    trk_beats[tracker] = alloc_beats_i;
    trk_sent[tracker] = '0;
    trk_line[tracker] = new_line;
    trk_first[tracker] = new_first;
    trk_order[tracker] = accepted;
    accepted++;
  end
  if (link_i) begin
    slot_used[link_slot_i] = 1'b1;
    slot_pending[link_slot_i] = 1'b1;
    slot_granted[link_slot_i] = 1'b0;
    slot_arrived[link_slot_i] = 1'b0;
    slot_decerr[link_slot_i] = 1'b0;
    slot_owner[link_slot_i] = link_tracker_i;
    split_left = split_left - link_beats_i;
    split_line = trk_line[split_trk];
    split_first = 1'b0;
    if (link_last_i) split_busy = 1'b0;
  end
  for (int channel = 0; channel < Channels; channel++) begin
    if (admit_i[channel]) begin
      slot_pending[admit_slot_i[(Channels-1-channel)*SlotBits+:SlotBits]] = 1'b0;
      slot_granted[admit_slot_i[(Channels-1-channel)*SlotBits+:SlotBits]] = 1'b1;
    end
  end
  if (arrive_b_i) begin
    slot_pending[arrive_b_slot_i] = 1'b0;
    slot_arrived[arrive_b_slot_i] = 1'b1;
    slot_decerr[arrive_b_slot_i] = 1'b1;
  end
  if (arrive_a_i) slot_arrived[arrive_a_slot_i] = 1'b1;
  if (rtl_rd_en_o === 1'b1) begin
    tracker = slot_owner[rtl_rd_slot_o];
    trk_sent[tracker] = trk_sent[tracker] + 1'b1;
    if (trk_sent[tracker] == trk_beats[tracker]) trk_live[tracker] = 1'b0;
  end
  if (rtl_free_o === 1'b1) slot_used[rtl_free_slot_o] = 1'b0;
endtask
