// ============================================================================
// stk_port_tq.svh
// Input rules of stk_port_tq in the gate comparison
// ============================================================================

// Each queued line is named by its response slot or write-buffer line, and
// the list links of its entry have no reset. The port pushes an entry only
// while it is not queued, with a slot below its tracker count, and each
// channel grants at most one presented head (the unit's a_push_slot,
// a_grant_needs_valid and a_grant_onehot). Random pushes and grants would
// link an entry twice or pop an empty list and read links never written.
// The field places are those of stk_chan_req_t (write [39], slot [29:23])
// at the eight read and eight write trackers of STK_CFG_AXI_PORT_PNR.
// adm_valid_o, adm_grant_i and adm_req_o hold channel 0 at the top.

localparam int Tenants = 8;
localparam int Channels = $bits(rtl_adm_valid_o) / Tenants;
localparam int RequestBits = $bits(push_req_i);
localparam int TrackerSlots = 8;
localparam int GrantRate = 50;

logic [2*TrackerSlots-1:0] entry_queued = '0;

initial begin
  if (RequestBits != 40 || $bits(rtl_adm_req_o) != Channels * Tenants * RequestBits) begin
    $display("FAIL: gate stk_port_tq (port widths differ from the input rules)");
    $finish;
  end
end

function automatic int entry_of(input logic [39:0] request);
  return request[39] * TrackerSlots + request[29:23];
endfunction

task automatic constrain_inputs;
  int found;
  int chosen;

  push_req_i[29:23] = $unsigned($random(seed)) % TrackerSlots;
  if (push_i && entry_queued[entry_of(push_req_i)]) begin
    push_i = 1'b0;
    refused++;
  end

  adm_grant_i = '0;
  for (int channel = 0; channel < Channels; channel++) begin
    found = 0;
    chosen = -1;
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      if (rtl_adm_valid_o[(Channels - 1 - channel) * Tenants + tenant] === 1'b1) begin
        found++;
        if ($unsigned($random(seed)) % found == 0) chosen = tenant;
      end
    end
    if (chosen >= 0 && $unsigned($random(seed)) % 100 < GrantRate)
      adm_grant_i[(Channels - 1 - channel) * Tenants + chosen] = 1'b1;
  end
endtask

task automatic observe;
  int element;

  for (int channel = 0; channel < Channels; channel++) begin
    for (int tenant = 0; tenant < Tenants; tenant++) begin
      element = channel * Tenants + tenant;
      if (adm_grant_i[(Channels - 1 - channel) * Tenants + tenant])
        entry_queued[entry_of(rtl_adm_req_o[(Channels*Tenants-1-element)*RequestBits+:RequestBits])] = 1'b0;
    end
  end
  if (push_i) entry_queued[entry_of(push_req_i)] = 1'b1;
endtask
