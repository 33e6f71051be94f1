// ============================================================================
// stk_tb_regs.svh
// Register offsets and the bring-up configuration
// ============================================================================

// ---- Register offsets ------------------------------------------------------

localparam int unsigned REG_ID = 'h000;
localparam int unsigned REG_CONFIG = 'h004;
localparam int unsigned REG_CTRL = 'h008;
localparam int unsigned REG_COMMIT = 'h00C;
localparam int unsigned REG_STATUS = 'h010;
localparam int unsigned REG_IRQ_STATUS = 'h014;
localparam int unsigned REG_IRQ_ENABLE = 'h018;
localparam int unsigned REG_PHY_ERROR = 'h01C;
localparam int unsigned REG_TIMING = 'h100;
localparam int unsigned REG_LATENCY = 'h180;
localparam int unsigned REG_REFRESH = 'h184;
localparam int unsigned REG_IDLE_CLOSE = 'h188;
localparam int unsigned REG_INIT_LEN = 'h200;
localparam int unsigned REG_INIT_TIMEOUT = 'h204;
localparam int unsigned REG_INIT_ENTRY = 'h280;
localparam int unsigned REG_MAP_COLUMN = 'h300;
localparam int unsigned REG_MAP_CHANNEL = 'h304;
localparam int unsigned REG_MAP_BG = 'h308;
localparam int unsigned REG_MAP_BANK = 'h30C;
localparam int unsigned REG_MAP_CTRL = 'h310;
localparam int unsigned REG_WIN_BASE_LO = 'h400;
localparam int unsigned REG_WIN_BASE_HI = 'h404;
localparam int unsigned REG_WIN_SIZE = 'h408;
localparam int unsigned REG_CONFINE = 'h40C;
localparam int unsigned REG_ROW_BASE = 'h410;
localparam int unsigned REG_WIN_CTRL = 'h414;
localparam int unsigned REG_PORT_CFG = 'h600;
localparam int unsigned REG_QUANTUM = 'h700;
localparam int unsigned REG_TOKEN_RATE = 'h720;
localparam int unsigned REG_TOKEN_DEPTH = 'h740;
localparam int unsigned REG_TENANT_QOS = 'h760;
localparam int unsigned REG_STARVE_CAP = 'h780;
localparam int unsigned REG_LC_RESERVE = 'h784;
localparam int unsigned REG_AGE_CAP_LC = 'h788;
localparam int unsigned REG_AGE_CAP_RD = 'h78C;
localparam int unsigned REG_AGE_CAP_WR = 'h790;
localparam int unsigned REG_WR_BATCH = 'h794;
localparam int unsigned REG_LC_POLICY = 'h798;
localparam int unsigned REG_PORT_CAP = 'h7A0;
localparam int unsigned REG_ERASURE_MASK = 'h800;
localparam int unsigned REG_CNT = 'h880;
localparam int unsigned REG_POWER_CTRL = 'h900;
localparam int unsigned REG_PD_IDLE = 'h904;
localparam int unsigned REG_SR_IDLE = 'h908;
localparam int unsigned REG_POWER_STATUS = 'h90C;
localparam int unsigned REG_SCRUB_CTRL = 'h920;
localparam int unsigned REG_SCRUB_INTERVAL = 'h924;
localparam int unsigned REG_SCRUB_RANGE = 'h928;
localparam int unsigned REG_SCRUB_PASSES = 'h930;
localparam int unsigned REG_ELOG_STATUS = 'h940;
localparam int unsigned REG_ELOG_ADDR = 'h944;
localparam int unsigned REG_ELOG_INFO = 'h948;
localparam int unsigned REG_ELOG_POP = 'h94C;
localparam int unsigned REG_ELOG_DROPS = 'h950;
localparam int unsigned REG_POISON_STATUS = 'h960;
localparam int unsigned REG_POISON_CTRL = 'h964;
localparam int unsigned REG_RD_LINES = 'hA00;
localparam int unsigned REG_CNT_CTRL = 'hA80;
localparam int unsigned REG_HIST_EDGE = 'hA84;
localparam int unsigned REG_HIST = 'hB00;

localparam int unsigned ELOG_DEPTH = 32;
localparam int unsigned HIST_BINS = 16;

localparam int unsigned ID_VALUE = 'h5354_4B01;

// Reads a port keeps outstanding, one per read tracker
localparam int unsigned READ_TRACKERS = 128;

// Writes a port keeps outstanding, one per write tracker
localparam int unsigned WRITE_TRACKERS = 64;

// STATUS bits
localparam int unsigned ST_INIT_DONE = 0;
localparam int unsigned ST_INIT_BUSY = 1;
localparam int unsigned ST_INIT_FAIL = 2;
localparam int unsigned ST_TIMING_PENDING = 3;
localparam int unsigned ST_ERASURE_PEND = 4;
localparam int unsigned ST_ERASURE_FULL = 8;
localparam int unsigned ST_MAP_CONFLICT = 12;
localparam int unsigned ST_IDLE = 13;
localparam int unsigned INIT_BITS = (1 << ST_INIT_DONE) | (1 << ST_INIT_BUSY) | (1 << ST_INIT_FAIL);

// IRQ_STATUS bits
localparam int unsigned IRQ_UNCORRECTABLE = 0;
localparam int unsigned IRQ_POISON = 1;
localparam int unsigned IRQ_PHY_ERROR = 4;
localparam int unsigned IRQ_INIT_FAIL = 5;
localparam int unsigned IRQ_LOG_OVERFLOW = 2;
localparam int unsigned IRQ_RECORD_OVERFLOW = 3;
localparam int unsigned IRQ_ERASURE_FULL = 6;
localparam int unsigned IRQ_REFRESH_OVERRUN = 7;
localparam int unsigned IRQ_SCRUB_PASS = 8;

// ---- Timing parameters -----------------------------------------------------
// Index order is the register order, so register offset = 0x100 + 4 * index.

localparam int unsigned T_RCD_RD = 0;
localparam int unsigned T_RCD_WR = 1;
localparam int unsigned T_RP = 2;
localparam int unsigned T_RAS = 3;
localparam int unsigned T_RC = 4;
localparam int unsigned T_RRD_S = 5;
localparam int unsigned T_RRD_L = 6;
localparam int unsigned T_FAW = 7;
localparam int unsigned T_CCD_S = 8;
localparam int unsigned T_CCD_L = 9;
localparam int unsigned T_RD2WR = 10;
localparam int unsigned T_WR2RD_S = 11;
localparam int unsigned T_WR2RD_L = 12;
localparam int unsigned T_RD2PRE = 13;
localparam int unsigned T_WR2PRE = 14;
localparam int unsigned T_RREFD = 15;
localparam int unsigned T_RFC_AB = 16;
localparam int unsigned T_RFC_PB = 17;
localparam int unsigned T_REFI = 18;
localparam int unsigned T_XP = 19;
localparam int unsigned T_CKE = 20;
localparam int unsigned T_XS = 21;
localparam int unsigned T_CKESR = 22;
localparam int unsigned T_MOD = 23;
localparam int unsigned NUM_TIMING = 24;

typedef int unsigned stk_tb_timing_t[NUM_TIMING];

// Reference set, DRAM clocks
localparam stk_tb_timing_t TIMING_REFERENCE = '{
    20,
    14,
    20,
    45,
    65,
    6,
    9,
    22,
    2,
    4,
    16,
    14,
    21,
    6,
    32,
    12,
    504,
    230,
    5616,
    11,
    8,
    519,
    11,
    22
};

// ---- Tenant window ---------------------------------------------------------

class stk_tb_tenant;
  bit                    enable;
  longint unsigned       base_line;
  int unsigned           log2;
  bit              [1:0] channel_mask;
  bit              [1:0] channel_value;
  bit              [3:0] bank_mask;
  bit              [3:0] bank_value;
  int unsigned           row_base;

  function longint unsigned base_byte();
    return base_line << 6;
  endfunction

  function longint unsigned lines();
    return longint'(1) << log2;
  endfunction
endclass

// ---- Bring-up configuration ------------------------------------------------

class stk_tb_setup;
  stk_tb_timing_t        timing;
  int unsigned           read_latency;
  int unsigned           write_latency;
  bit                    refresh_per_bank;
  int unsigned           postpone_max;
  int unsigned           pullin_max;
  int unsigned           idle_close;

  int unsigned           col_sel          [      COL_W];
  int unsigned           channel_sel      [       CH_W];
  int unsigned           bank_group_sel   [       BG_W];
  int unsigned           bank_sel         [       BA_W];
  bit                    xor_en;
  stk_tb_tenant          tenant           [NUM_TENANTS];
  bit                    port_from_user   [          4];
  int unsigned           port_tenant      [          4];
  int unsigned           quantum          [NUM_TENANTS];

  int unsigned           init_len;
  bit             [31:0] init_entry       [         32];
  int unsigned           train_timeout;
  int unsigned           train_delay;

  function new();
    timing           = TIMING_REFERENCE;
    read_latency     = 8;
    write_latency    = 6;
    refresh_per_bank = 0;
    postpone_max     = 8;
    pullin_max       = 8;
    idle_close       = 16;
    col_sel          = '{0, 1, 2, 3};
    channel_sel      = '{4, 5};
    bank_group_sel   = '{6, 7};
    bank_sel         = '{8, 9};
    xor_en           = 0;
    foreach (tenant[t]) tenant[t] = new();
    port_from_user = '{1, 1, 1, 1};
    port_tenant    = '{0, 1, 2, 3};
    quantum        = '{default: 1};
    init_len       = 4;
    init_entry     = '{default: 0};
    init_entry[0]  = {8'd0, 8'h12, 16'd4};
    init_entry[1]  = {8'd1, 8'h34, 16'd2};
    init_entry[2]  = {8'd2, 8'h56, 16'd8};
    init_entry[3]  = {8'd15, 8'h01, 16'd16};
    train_timeout  = 2000;
    train_delay    = 40;
    shared_windows(14);
  endfunction

  // Eight windows of 2^log2 lines that share every cell, each tenant on its
  // own rows. Bases are spread over the host space.
  function void shared_windows(int unsigned log2);
    int unsigned rows;
    rows = 1 << (log2 - 10);
    foreach (tenant[t]) begin
      tenant[t].enable        = 1;
      tenant[t].log2          = log2;
      tenant[t].base_line     = (longint'(t) + 1) << 25;
      tenant[t].channel_mask  = 0;
      tenant[t].channel_value = 0;
      tenant[t].bank_mask     = 0;
      tenant[t].bank_value    = 0;
      tenant[t].row_base      = t * rows;
    end
  endfunction

  // Rows a tenant covers in each of its cells
  function int unsigned rows_of(int unsigned t);
    int unsigned free_bits;
    free_bits = 4;
    for (int k = 0; k < CH_W; k++) if (!tenant[t].channel_mask[k]) free_bits++;
    for (int k = 0; k < 4; k++) if (!tenant[t].bank_mask[k]) free_bits++;
    if (tenant[t].log2 <= free_bits) return 1;
    return 1 << (tenant[t].log2 - free_bits);
  endfunction

  // Gives every enabled tenant its own rows, one range after another, so
  // tenants never overlap whatever their confinement.
  function void pack_rows();
    int unsigned next_row;
    next_row = 0;
    foreach (tenant[t]) begin
      if (!tenant[t].enable) continue;
      tenant[t].row_base = next_row;
      next_row += rows_of(t);
    end
  endfunction

  function bit [31:0] latency_reg();
    return {19'd0, 5'(write_latency), 3'd0, 5'(read_latency)};
  endfunction

  function bit [31:0] refresh_reg();
    return {20'd0, 4'(pullin_max), 4'(postpone_max), 3'd0, refresh_per_bank};
  endfunction

  function bit [31:0] confine_reg(int unsigned t);
    return {
      16'd0,
      tenant[t].bank_value,
      tenant[t].bank_mask,
      2'd0,
      tenant[t].channel_value,
      2'd0,
      tenant[t].channel_mask
    };
  endfunction
endclass
