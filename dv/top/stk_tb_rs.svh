// ============================================================================
// stk_tb_rs.svh
// RS(72,64) reference encoder and syndromes
// ============================================================================

class stk_tb_rs;
  // ---- Field tables ----------------------------------------------------------

  localparam int unsigned FIELD_POLY = 'h11D;
  localparam int unsigned PARITY = CHECK_SYMBOLS;

  // Poison pattern P, check byte 0 in the low byte
  localparam bit [CHECK_W-1:0] POISON_CHECK = 64'h9258_1723_0A15_4031;

  static bit          [       7:0]      exp_table       [       512];
  static int unsigned                   log_table       [       256];
  static bit          [       7:0]      generator       [PARITY + 1];
  static int unsigned                   position        [   SYMBOLS];
  static bit          [PARITY-1:0][7:0] poison_syndrome;
  static stk_word_t                     poison_pattern;
  static bit                            ready;

  static function void build();
    int unsigned value;
    if (ready) return;
    value = 1;
    for (int i = 0; i < 255; i++) begin
      exp_table[i] = 8'(value);
      log_table[value] = i;
      value = value << 1;
      if (value & 'h100) value = value ^ FIELD_POLY;
    end
    for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];

    // g(x) = (x - a^1) ... (x - a^8), coefficient i of x^i
    generator = '{default: 8'h00};
    generator[0] = 8'h01;
    for (int root = 1; root <= PARITY; root++) begin
      for (int i = PARITY; i >= 0; i--) begin
        generator[i] = mul(generator[i], exp_table[root]) ^ ((i > 0) ? generator[i-1] : 8'h00);
      end
    end

    set_layout();
    ready = 1;
    poison_syndrome = syndromes(poison_pattern);
  endfunction

  // ---- Codeword layout -------------------------------------------------------
  // Check byte j is the coefficient of x^j and data byte k that of x^(8+k),
  // so lane i of the word holds coefficient (i + 8) mod 72.

  static function void set_layout();
    for (int lane = 0; lane < 64; lane++) position[lane] = lane + 8;
    for (int lane = 64; lane < SYMBOLS; lane++) position[lane] = lane - 64;
    poison_pattern = '0;
    poison_pattern[DATA_W+:CHECK_W] = POISON_CHECK;
  endfunction

  static function bit [7:0] mul(bit [7:0] a, bit [7:0] b);
    if (a == 0 || b == 0) return 8'h00;
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  static function bit [7:0] lane(stk_word_t word, int unsigned index);
    return word[index*8+:8];
  endfunction

  // ---- Encoder ---------------------------------------------------------------
  // Parity is the remainder of the data polynomial (already at x^8 and up)
  // divided by g(x), computed by long division from the top coefficient.

  static function stk_word_t encode(stk_data_t data);
    bit [7:0] coefficient[72];
    bit [7:0] remainder[PARITY];
    bit [7:0] feedback;
    stk_word_t word;
    build();
    coefficient = '{default: 8'h00};
    for (int lane = 0; lane < 64; lane++) coefficient[position[lane]] = data[lane*8+:8];
    remainder = '{default: 8'h00};
    for (int power = 71; power >= PARITY; power--) begin
      feedback = coefficient[power] ^ remainder[PARITY-1];
      for (int i = PARITY - 1; i > 0; i--)
      remainder[i] = remainder[i-1] ^ mul(feedback, generator[i]);
      remainder[0] = mul(feedback, generator[0]);
    end
    word = '0;
    word[DATA_W-1:0] = data;
    for (int lane = 64; lane < SYMBOLS; lane++) word[lane*8+:8] = remainder[position[lane]];
    return word;
  endfunction

  // ---- Syndromes -------------------------------------------------------------
  // S_i = c(a^i) for i = 1 .. 8, returned as S_1 in index 0.

  static function bit [PARITY-1:0][7:0] syndromes(stk_word_t word);
    bit [PARITY-1:0][7:0] result;
    bit [7:0] value;
    build();
    result = '0;
    for (int lane = 0; lane < SYMBOLS; lane++) begin
      value = word[lane*8+:8];
      if (value != 0) begin
        for (int i = 0; i < PARITY; i++) begin
          result[i] = result[i] ^ exp_table[(log_table[value]+(i+1)*position[lane])%255];
        end
      end
    end
    return result;
  endfunction

  static function bit is_codeword(stk_word_t word);
    return syndromes(word) == '0;
  endfunction

  static function bit is_poisoned(stk_word_t word);
    bit [PARITY-1:0][7:0] value;
    build();
    if (poison_pattern == '0) return 0;
    value = syndromes(word);
    return value == poison_syndrome;
  endfunction

  static function stk_word_t poison(stk_data_t data);
    return encode(data) ^ poison_pattern;
  endfunction
endclass
