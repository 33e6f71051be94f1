// ============================================================================
// stk_gate_tb.sv
// RTL and netlist of one unit run in lockstep
// ============================================================================

`timescale 1ns / 1ps

module stk_gate_tb;

  localparam int ErrorPrints = 20;
  localparam int NamePrints = 10;

  // Percent chance that an input takes a new value in a cycle, drawn for
  // every RatePhase random cycles, so that settings hold long enough for
  // timers and state machines to move
  localparam int RatePhase = 50;

  function automatic int rate(input int choice);
    case (choice)
      0: return 100;
      1: return 25;
      2: return 5;
      default: return 1;
    endcase
  endfunction

  int seed;
  int seed_given;
  int reset_cycles;
  int idle_cycles;
  int random_cycles;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  // ---- Both sides and their inputs --------------------------------------------
  // stk_gate_ports.svh declares every input once, the outputs of each side
  // as rtl_<name> and gate_<name>, and the instances <unit>_rtl and
  // <unit>_gate.

  `include "stk_gate_ports.svh"

  // ---- Input rules -------------------------------------------------------------
  // A unit that reads storage its interface never lets it read unwritten has
  // an include of its own. constrain_inputs bends the random inputs of a
  // cycle, and observe records the cycle once the outputs have settled.

  int refused = 0;

`ifdef STK_GATE_RULES
  `include "stk_gate_rules.svh"
`else
  task automatic constrain_inputs;
  endtask

  task automatic observe;
  endtask
`endif

  // ---- Comparison ----------------------------------------------------------------
  // A bit that the RTL shows as 0 or 1 must be the same in the netlist. A bit
  // that the RTL shows as X is not compared in that cycle.

  logic [OutputBits-1:0] known_once = '0;
  logic [OutputBits-1:0] seen_zero = '0;
  logic [OutputBits-1:0] seen_one = '0;
  longint compared = 0;
  longint unknown_again = 0;
  int errors = 0;
  int first_error = -1;

  task automatic compare(input int cycle);
    logic rtl_bit;
    logic gate_bit;
    string name;
    int bit_index;

    if (rtl_out === gate_out && (^rtl_out) !== 1'bx) begin
      known_once = '1;
      seen_zero |= ~rtl_out;
      seen_one |= rtl_out;
      compared += OutputBits;
      return;
    end
    for (int i = 0; i < OutputBits; i++) begin
      rtl_bit  = rtl_out[i];
      gate_bit = gate_out[i];
      if (rtl_bit === 1'b0 || rtl_bit === 1'b1) begin
        known_once[i] = 1'b1;
        seen_zero[i] |= !rtl_bit;
        seen_one[i] |= rtl_bit;
        compared++;
        if (gate_bit !== rtl_bit) begin
          errors++;
          if (first_error < 0) first_error = cycle;
          if (errors <= ErrorPrints) begin
            name_bit(i, name, bit_index);
            $display("gate: cycle %0d (%0s): %0s[%0d] is %b in the netlist, %b in the RTL", cycle,
                     cycle < reset_cycles ? "in reset" : "after reset", name, bit_index, gate_bit,
                     rtl_bit);
          end
        end
      end else if (known_once[i]) begin
        unknown_again++;
      end
    end
  endtask

  // Bits that the RTL never showed as known, by port
  task automatic report_never_known(output int count);
    string name;
    string last_name;
    int bit_index;
    int printed;

    count = 0;
    printed = 0;
    last_name = "";
    for (int i = OutputBits - 1; i >= 0; i--) begin
      if (!known_once[i]) begin
        count++;
        name_bit(i, name, bit_index);
        if (name != last_name && printed < NamePrints) begin
          $display("gate: %0s[%0d] and below never known in the RTL", name, bit_index);
          printed++;
        end
        last_name = name;
      end
    end
  endtask

  // ---- Sequence ------------------------------------------------------------------
  // Inputs change at the falling edge and every cycle is compared 1 ns before
  // its rising edge. Reset falls 1 ns after time zero, so cycle 0 sees only
  // the asynchronous reset, and rises at the falling edge ahead of the first
  // idle cycle. The inputs are zero in reset and in the idle cycles.

  int never_known;
  int toggled;
  int change_rate;
  int cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_given = seed;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 20;
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = 500;
    cycles = reset_cycles + idle_cycles + random_cycles;

    clear_inputs();
    #1 rst_ni = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle == reset_cycles) rst_ni = 1'b1;
      if (cycle >= reset_cycles + idle_cycles) begin
        if ((cycle - reset_cycles - idle_cycles) % RatePhase == 0) change_rate = rate(($unsigned($random(seed)) % 4));
        randomize_inputs(change_rate);
        constrain_inputs();
      end
      if (cycle == 0) #3;
      else #4;
      compare(cycle);
      observe();
      @(negedge clk_i);
    end

    report_never_known(never_known);
    toggled = 0;
    for (int i = 0; i < OutputBits; i++) toggled += seen_zero[i] && seen_one[i];
    $display("gate: %0s seed %0d, %0d reset, %0d idle and %0d random cycles, %0d output bits, %0d of them seen at 0 and at 1",
             `STK_GATE_UNIT, seed_given, reset_cycles, idle_cycles, random_cycles, OutputBits, toggled);
    $display("gate: %0s %0d bit-cycles compared, %0d output bits never known in the RTL, %0d bit-cycles unknown in the RTL after being known, %0d random inputs refused, %0d errors",
             `STK_GATE_UNIT, compared, never_known, unknown_again, refused, errors);
    // Without random inputs a data output may stay unknown, so bits never
    // known in the RTL fail only when random inputs were applied.
    if (errors == 0 && (never_known == 0 || random_cycles == 0)) $display("PASS: gate %0s", `STK_GATE_UNIT);
    else if (errors != 0) $display("FAIL: gate %0s (first error in cycle %0d)", `STK_GATE_UNIT, first_error);
    else $display("FAIL: gate %0s (output bits never known in the RTL)", `STK_GATE_UNIT);
    $finish;
  end

endmodule
