// ============================================================================
// stk_tb_util.svh
// Random source, log and shared helpers
// ============================================================================

// ---- Random source ---------------------------------------------------------
// splitmix64, so a seed gives the same stream on every host and build.

class stk_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    longint unsigned z;
    z = next64();
    return z[63:32];
  endfunction

  // Uniform in 0 .. count-1
  function int unsigned below(int unsigned count);
    longint unsigned z;
    if (count <= 1) return 0;
    z = longint'(next32()) * longint'(count);
    return int'(z >> 32);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function stk_data_t data();
    stk_data_t value;
    for (int i = 0; i < DATA_W / 64; i++) value[i*64+:64] = next64();
    return value;
  endfunction

  function stk_word_t word();
    stk_word_t value;
    for (int i = 0; i < WORD_W / 64; i++) value[i*64+:64] = next64();
    return value;
  endfunction

  function stk_strb_t strb();
    return {next64()};
  endfunction

  function longint unsigned seed_for(int unsigned stream);
    return next64() ^ (longint'(stream) * 64'hD6E8_FEB8_6659_FD93);
  endfunction
endclass

// ---- Log and failure count -------------------------------------------------

class stk_tb_log;
  static longint cycle;
  static int unsigned errors;
  static int unsigned max_errors = 20;
  static bit verbose;
  static bit capture;
  static string captured[$];

  // In capture mode errors are collected for a model self-test to inspect.
  static function void error(string text);
    if (capture) begin
      captured.push_back(text);
      return;
    end
    errors++;
    $display("ERROR   [%0d] %s", cycle, text);
    if (errors >= max_errors) begin
      $display("FAIL: stopped after %0d errors", errors);
      $fatal(1, "too many errors");
    end
  endfunction

  static function void info(string text);
    $display("INFO    [%0d] %s", cycle, text);
  endfunction

  static function void debug(string text);
    if (verbose) $display("DEBUG   [%0d] %s", cycle, text);
  endfunction
endclass

// ---- Clock tick shared by the agents --------------------------------------

class stk_tb_clock;
  event   tick;
  longint cycle;

  task wait_cycles(int unsigned count);
    repeat (count) @(tick);
  endtask
endclass

// ---- Background content of unwritten lines ---------------------------------
// A line never written since the stack powered up reads as the codeword of
// this pattern, so reads of fresh lines are checked too.

function automatic stk_data_t stk_tb_background(int unsigned channel, int unsigned key);
  stk_data_t value;
  stk_tb_rng rng;
  rng   = new({32'(channel) + 32'h5A5A_0000, key});
  value = rng.data();
  return value;
endfunction
