// ============================================================================
// stk_pkg.sv
// Shared configuration, request, response and PHY types
// ============================================================================

package stk_pkg;

  // Several constants serve only one of the two shipped builds.
  /* verilator lint_off UNUSEDPARAM */

  // ---- Configuration ---------------------------------------------------------

  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_channels;
    int unsigned num_bank_groups;
    int unsigned banks_per_group;
    int unsigned row_bits;
    int unsigned col_bits;
    int unsigned queue_depth;
    int unsigned rd_outstanding;
    int unsigned wr_outstanding;
    int unsigned num_tenants;
    int unsigned id_width;
    int unsigned user_width;
    int unsigned addr_width;
    int unsigned nat_tag_width;
    int unsigned chan_rsp_depth;
    int unsigned rmw_depth;
    int unsigned init_table_depth;
    int unsigned rfm_en;
    int unsigned rfm_track_entries;
  } stk_cfg_t;

  localparam stk_cfg_t STK_CFG_AXI = '{
      num_ports         : 4,
      num_channels      : 4,
      num_bank_groups   : 4,
      banks_per_group   : 4,
      row_bits          : 15,
      col_bits          : 4,
      queue_depth       : 64,
      rd_outstanding    : 128,
      wr_outstanding    : 64,
      num_tenants       : 8,
      id_width          : 8,
      user_width        : 8,
      addr_width        : 40,
      nat_tag_width     : 8,
      chan_rsp_depth    : 32,
      rmw_depth         : 16,
      init_table_depth  : 32,
      rfm_en            : 0,
      rfm_track_entries : 8
  };

  localparam stk_cfg_t STK_CFG_NAT = '{
      num_ports         : 8,
      num_channels      : 4,
      num_bank_groups   : 4,
      banks_per_group   : 4,
      row_bits          : 15,
      col_bits          : 4,
      queue_depth       : 64,
      rd_outstanding    : 128,
      wr_outstanding    : 64,
      num_tenants       : 8,
      id_width          : 8,
      user_width        : 8,
      addr_width        : 40,
      nat_tag_width     : 8,
      chan_rsp_depth    : 32,
      rmw_depth         : 16,
      init_table_depth  : 32,
      rfm_en            : 0,
      rfm_track_entries : 8
  };

  // ---- Field widths ----------------------------------------------------------
  // Struct fields are sized for the largest shipped build. A build with
  // smaller sizes leaves the upper bits of index fields at zero.

  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned CH_W = 2;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned BANK_ID_W = BG_W + BA_W;
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned ROW_W = 15;
  localparam int unsigned COL_W = 4;
  localparam int unsigned TENANT_W = 3;
  localparam int unsigned NUM_TENANTS = 8;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned ID_W = 8;
  localparam int unsigned USER_W = 8;
  localparam int unsigned NAT_TAG_W = 8;
  localparam int unsigned RSP_SLOT_W = 7;
  localparam int unsigned WBUF_IDX_W = 6;
  localparam int unsigned ENTRY_W = 6;
  localparam int unsigned RMW_SLOT_W = 4;
  localparam int unsigned CMD_ADDR_W = 16;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned SLOTS = 4;

  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned CHECK_W = 64;
  localparam int unsigned WORD_W = DATA_W + CHECK_W;
  localparam int unsigned SYMBOLS = WORD_W / 8;
  localparam int unsigned CHECK_SYMBOLS = CHECK_W / 8;
  localparam int unsigned MAX_ERASURES = 8;
  localparam int unsigned COUNT4_W = 4;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [DATA_W-1:0] stk_data_t;
  typedef logic [STRB_W-1:0] stk_strb_t;
  typedef logic [WORD_W-1:0] stk_word_t;
  typedef logic [SYMBOLS-1:0] stk_lane_mask_t;
  typedef logic [LINE_ADDR_W-1:0] stk_line_addr_t;
  typedef logic [TENANT_W-1:0] stk_tenant_t;

  // ---- Physical line address -------------------------------------------------

  typedef struct packed {
    logic [CH_W-1:0]  channel;
    logic [BG_W-1:0]  bank_group;
    logic [BA_W-1:0]  bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
  } stk_phys_addr_t;

  // ---- PHY command lanes -----------------------------------------------------

  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REFAB = 4'd4,
    ROW_REFPB = 4'd5,
    ROW_MRS   = 4'd6,
    ROW_PDE   = 4'd7,
    ROW_PDX   = 4'd8,
    ROW_SRE   = 4'd9,
    ROW_SRX   = 4'd10,
    ROW_RFM   = 4'd11,
    ROW_DRFM  = 4'd12
  } stk_row_op_e;

  typedef enum logic [1:0] {
    COL_RD  = 2'd0,
    COL_RDA = 2'd1,
    COL_WR  = 2'd2,
    COL_WRA = 2'd3
  } stk_col_op_e;

  // For ROW_MRS, addr carries the mode register number in [15:8] and the
  // value in [7:0]. For ROW_ACT and ROW_DRFM it carries the row in
  // [ROW_W-1:0].
  typedef struct packed {
    logic                  valid;
    stk_row_op_e           op;
    logic [BG_W-1:0]       bank_group;
    logic [BA_W-1:0]       bank;
    logic [CMD_ADDR_W-1:0] addr;
    logic [SLOT_W-1:0]     slot;
  } stk_row_cmd_t;

  typedef struct packed {
    logic              valid;
    stk_col_op_e       op;
    logic [BG_W-1:0]   bank_group;
    logic [BA_W-1:0]   bank;
    logic [COL_W-1:0]  column;
    logic [SLOT_W-1:0] slot;
  } stk_col_cmd_t;

  typedef struct packed {
    stk_row_cmd_t row;
    stk_col_cmd_t col;
  } stk_phy_cmd_t;

  typedef struct packed {
    logic      valid;
    stk_word_t data;
  } stk_phy_wdata_t;

  typedef struct packed {
    logic      valid;
    stk_word_t data;
  } stk_phy_rdata_t;

  // ---- ECC status ------------------------------------------------------------

  typedef enum logic [1:0] {
    ECC_CLEAN         = 2'd0,
    ECC_CORRECTED     = 2'd1,
    ECC_UNCORRECTABLE = 2'd2,
    ECC_POISON        = 2'd3
  } stk_ecc_class_e;

  // errors counts corrected symbols outside the erased lanes, erasures is the
  // number of erased lanes in the mask the word was decoded with, and outside
  // is set when any corrected symbol lies outside the erased lanes.
  typedef struct packed {
    stk_ecc_class_e      ecc_class;
    logic [COUNT4_W-1:0] errors;
    logic [COUNT4_W-1:0] erasures;
    logic                outside;
  } stk_ecc_status_t;

  // ---- Line response status --------------------------------------------------

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } stk_resp_e;

  // ---- Line location in a channel ---------------------------------------------

  typedef struct packed {
    logic [BG_W-1:0]  bank_group;
    logic [BA_W-1:0]  bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
  } stk_line_loc_t;

  // ---- Admission request (port to channel) -----------------------------------
  // slot is the port response-buffer slot for a read and the port write-buffer
  // index for a write. A scrub is a partial write with no write data, and its
  // port, slot and tenant are unused. lc is filled in by stk_qos at admission
  // from the committed class flags, so ports leave it clear.

  typedef struct packed {
    logic                  write;
    logic                  partial;
    logic                  scrub;
    logic                  lc;
    stk_tenant_t           tenant;
    logic [PORT_W-1:0]     port;
    logic [RSP_SLOT_W-1:0] slot;
    logic [BG_W-1:0]       bank_group;
    logic [BA_W-1:0]       bank;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      column;
  } stk_chan_req_t;

  typedef struct packed {
    stk_data_t data;
    stk_strb_t strb;
  } stk_wdata_t;

  // ---- Read return tag -------------------------------------------------------

  typedef struct packed {
    logic                  rmw;
    logic                  scrub;
    logic [PORT_W-1:0]     port;
    logic [RSP_SLOT_W-1:0] slot;
    logic [ENTRY_W-1:0]    entry;
    logic [RMW_SLOT_W-1:0] rmw_slot;
    stk_line_loc_t         loc;
  } stk_rd_tag_t;

  // ---- Line response (channel to port) ---------------------------------------

  typedef struct packed {
    logic [RSP_SLOT_W-1:0] slot;
    stk_resp_e             resp;
    stk_data_t             data;
  } stk_line_rsp_t;

  // ---- Refresh management ------------------------------------------------------
  // Row-lane command of one channel seen by stk_rfm in its issue cycle, with
  // the tenant of the entry that caused an ACT, and the mitigation that
  // stk_rfm asks of one bank.

  typedef struct packed {
    stk_row_cmd_t cmd;
    stk_tenant_t  tenant;
  } stk_rfm_obs_t;

  typedef enum logic [1:0] {
    RFM_REQ_NONE = 2'd0,
    RFM_REQ_RFM  = 2'd1,
    RFM_REQ_DRFM = 2'd2
  } stk_rfm_kind_e;

  typedef struct packed {
    stk_rfm_kind_e    kind;
    logic [ROW_W-1:0] row;
  } stk_rfm_req_t;

  // ---- Scheduler and timing checker -----------------------------------------
  // ok is set when the command is legal in some slot of the cycle, and slot is
  // the earliest such slot. In a ready_next view only ok is meaningful.

  typedef struct packed {
    logic              ok;
    logic [SLOT_W-1:0] slot;
  } stk_slot_t;

  typedef struct packed {
    stk_slot_t act;
    stk_slot_t pre;
    stk_slot_t rd;
    stk_slot_t wr;
    stk_slot_t refpb;
  } stk_bank_ready_t;

  typedef struct packed {
    stk_slot_t prea;
    stk_slot_t refab;
    stk_slot_t mrs;
    stk_slot_t pde;
    stk_slot_t pdx;
    stk_slot_t sre;
    stk_slot_t srx;
  } stk_chan_ready_t;

  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
  } stk_bank_state_t;

  typedef struct packed {
    logic                 valid;
    logic                 urgent;
    logic                 per_bank;
    logic [BANK_ID_W-1:0] bank;
  } stk_ref_req_t;

  // ---- Scheduler, write buffer and read return -------------------------------

  typedef struct packed {
    logic                  valid;
    logic [ENTRY_W-1:0]    entry;
    logic                  rmw;
    logic [RMW_SLOT_W-1:0] rmw_slot;
  } stk_wr_issue_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
  } stk_entry_evt_t;

  // Write-buffer line taken by an enqueued write, RMW or scrub
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               scrub;
  } stk_wbuf_alloc_t;

  // RMW old line merged. skip retires the entry without a write, which only
  // a scrub whose read needs no write-back does.
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               skip;
  } stk_rmw_done_t;

  typedef struct packed {
    logic                  valid;
    logic [RMW_SLOT_W-1:0] slot;
  } stk_rmw_evt_t;

  typedef struct packed {
    logic                  valid;
    logic [RMW_SLOT_W-1:0] slot;
    stk_ecc_status_t       status;
    logic                  missing;
    stk_data_t             data;
  } stk_rmw_fill_t;

  // One decoded line. record is set when the poison record held the line, and
  // status then reads ECC_POISON whatever the decoder found.
  typedef struct packed {
    logic            valid;
    stk_ecc_status_t status;
    logic            missing;
    logic            scrub;
    logic            record;
    stk_line_loc_t   loc;
  } stk_ecc_evt_t;

  // ---- Timing registers (DRAM clocks) ----------------------------------------

  typedef struct packed {
    logic [7:0]  t_rcd_rd;
    logic [7:0]  t_rcd_wr;
    logic [7:0]  t_rp;
    logic [7:0]  t_ras;
    logic [7:0]  t_rc;
    logic [7:0]  t_rrd_s;
    logic [7:0]  t_rrd_l;
    logic [7:0]  t_faw;
    logic [7:0]  t_ccd_s;
    logic [7:0]  t_ccd_l;
    logic [7:0]  t_rd2wr;
    logic [7:0]  t_wr2rd_s;
    logic [7:0]  t_wr2rd_l;
    logic [7:0]  t_rd2pre;
    logic [7:0]  t_wr2pre;
    logic [7:0]  t_rrefd;
    logic [11:0] t_rfc_ab;
    logic [11:0] t_rfc_pb;
    logic [15:0] t_refi;
    logic [7:0]  t_xp;
    logic [7:0]  t_cke;
    logic [11:0] t_xs;
    logic [7:0]  t_ckesr;
    logic [7:0]  t_mod;
  } stk_timing_t;

  // ---- Reference timing set (DRAM clocks) ------------------------------------
  // Reset value of the timing registers and of the active timing copy

  localparam stk_timing_t STK_TIMING_REF = '{
      t_rcd_rd  : 8'd20,
      t_rcd_wr  : 8'd14,
      t_rp      : 8'd20,
      t_ras     : 8'd45,
      t_rc      : 8'd65,
      t_rrd_s   : 8'd6,
      t_rrd_l   : 8'd9,
      t_faw     : 8'd22,
      t_ccd_s   : 8'd2,
      t_ccd_l   : 8'd4,
      t_rd2wr   : 8'd16,
      t_wr2rd_s : 8'd14,
      t_wr2rd_l : 8'd21,
      t_rd2pre  : 8'd6,
      t_wr2pre  : 8'd32,
      t_rrefd   : 8'd12,
      t_rfc_ab  : 12'd504,
      t_rfc_pb  : 12'd230,
      t_refi    : 16'd5616,
      t_xp      : 8'd11,
      t_cke     : 8'd8,
      t_xs      : 12'd519,
      t_ckesr   : 8'd11,
      t_mod     : 8'd22
  };

  // ---- Channel control registers (static or live) ----------------------------

  typedef enum logic {
    REF_ALL_BANK = 1'b0,
    REF_PER_BANK = 1'b1
  } stk_ref_mode_e;

  typedef struct packed {
    logic [4:0]    rl;
    logic [4:0]    wl;
    stk_ref_mode_e ref_mode;
    logic [3:0]    ref_postpone_max;
    logic [3:0]    ref_pullin_max;
    logic [7:0]    idle_close;
  } stk_chan_ctrl_t;

  localparam stk_chan_ctrl_t CHAN_CTRL_RESET = '{
      rl               : 5'd8,
      wl               : 5'd6,
      ref_mode         : REF_ALL_BANK,
      ref_postpone_max : 4'd8,
      ref_pullin_max   : 4'd8,
      idle_close       : 8'd16
  };

  // ---- Address map registers -------------------------------------------------
  // Each select names a bit of the low sixteen bits of the window offset.

  localparam int unsigned MAP_SEL_W = 4;
  localparam int unsigned MAP_FIELD_W = 16;

  typedef struct packed {
    logic [COL_W-1:0][MAP_SEL_W-1:0] col_sel;
    logic [CH_W-1:0][MAP_SEL_W-1:0]  channel_sel;
    logic [BG_W-1:0][MAP_SEL_W-1:0]  bank_group_sel;
    logic [BA_W-1:0][MAP_SEL_W-1:0]  bank_sel;
    logic                            xor_en;
  } stk_map_cfg_t;

  localparam int unsigned WIN_LOG2_W = 6;

  typedef struct packed {
    logic                  enable;
    stk_line_addr_t        win_base;
    logic [WIN_LOG2_W-1:0] win_log2;
    logic [CH_W-1:0]       channel_mask;
    logic [CH_W-1:0]       channel_value;
    logic [BANK_ID_W-1:0]  bank_mask;
    logic [BANK_ID_W-1:0]  bank_value;
    logic [ROW_W-1:0]      row_base;
  } stk_tenant_cfg_t;

  typedef enum logic {
    TENANT_FROM_REG  = 1'b0,
    TENANT_FROM_USER = 1'b1
  } stk_tenant_src_e;

  typedef struct packed {
    stk_tenant_src_e tenant_src;
    stk_tenant_t     tenant_id;
  } stk_port_cfg_t;

  // ---- QoS registers ---------------------------------------------------------

  localparam int unsigned QUANTUM_W = 8;
  localparam int unsigned TOKEN_RATE_W = 12;
  localparam int unsigned TOKEN_FRAC_W = 8;
  localparam int unsigned TOKEN_DEPTH_W = 12;
  localparam int unsigned STARVE_W = 16;
  localparam int unsigned AGE_CAP_W = 12;
  localparam int unsigned ENTRY_COUNT_W = ENTRY_W + 1;
  localparam int unsigned LC_PASS_W = 4;

  // Scheduler policy, committed with the QoS registers
  typedef struct packed {
    logic [AGE_CAP_W-1:0] age_cap_lc;
    logic [AGE_CAP_W-1:0] age_cap_rd;
    logic [AGE_CAP_W-1:0] age_cap_wr;
    logic [ENTRY_COUNT_W-1:0] wr_high;
    logic [ENTRY_COUNT_W-1:0] wr_low;
    logic [ENTRY_COUNT_W-1:0] wr_min_batch;
    logic [AGE_CAP_W-1:0] lc_wait;
    logic [LC_PASS_W-1:0] lc_pass_max;
  } stk_sched_cfg_t;

  // token_rate is in 1/256 line per cycle, token_depth in lines
  typedef struct packed {
    logic [NUM_TENANTS-1:0][QUANTUM_W-1:0]     quantum;
    logic [NUM_TENANTS-1:0][TOKEN_RATE_W-1:0]  token_rate;
    logic [NUM_TENANTS-1:0][TOKEN_DEPTH_W-1:0] token_depth;
    logic [NUM_TENANTS-1:0]                    work_conserving;
    logic [NUM_TENANTS-1:0]                    latency_class;
    logic [NUM_TENANTS-1:0][ENTRY_COUNT_W-1:0] entry_cap;
    logic [NUM_TENANTS-1:0][RSP_SLOT_W:0]      rd_slot_cap;
    logic [NUM_TENANTS-1:0][WBUF_IDX_W:0]      wr_line_cap;
    logic [STARVE_W-1:0]                       starve_cap;
    logic [ENTRY_COUNT_W-1:0]                  lc_reserve;
    stk_sched_cfg_t                            sched;
  } stk_qos_cfg_t;

  localparam stk_sched_cfg_t STK_SCHED_CFG_RESET = '{
      age_cap_lc   : 12'd64,
      age_cap_rd   : 12'd512,
      age_cap_wr   : 12'd1024,
      wr_high      : 7'd32,
      wr_low       : 7'd8,
      wr_min_batch : 7'd8,
      lc_wait      : 12'd32,
      lc_pass_max  : 4'd4
  };

  localparam stk_qos_cfg_t STK_QOS_CFG_RESET = '{
      quantum         : {NUM_TENANTS{8'd1}},
      token_rate      : {NUM_TENANTS{12'd1024}},
      token_depth     : {NUM_TENANTS{12'd256}},
      work_conserving : {NUM_TENANTS{1'b1}},
      latency_class   : '0,
      entry_cap       : {NUM_TENANTS{7'd64}},
      rd_slot_cap     : {NUM_TENANTS{8'd128}},
      wr_line_cap     : {NUM_TENANTS{7'd64}},
      starve_cap      : 16'd1024,
      lc_reserve      : '0,
      sched           : STK_SCHED_CFG_RESET
  };

  // ---- Power states ------------------------------------------------------------

  typedef struct packed {
    logic        pd_enable;
    logic [15:0] pd_idle;
    logic        sr_enable;
    logic [23:0] sr_idle;
    logic        sr_request;
  } stk_power_cfg_t;

  localparam stk_power_cfg_t POWER_CFG_RESET = '{
      pd_enable  : 1'b0,
      pd_idle    : 16'd64,
      sr_enable  : 1'b0,
      sr_idle    : 24'd65536,
      sr_request : 1'b0
  };

  typedef enum logic [1:0] {
    POWER_ACTIVE = 2'd0,
    POWER_DOWN   = 2'd1,
    POWER_SELF   = 2'd2
  } stk_power_state_e;

  // ---- Patrol scrub and error log -------------------------------------------

  typedef struct packed {
    logic             enable;
    logic [23:0]      interval;
    logic [ROW_W-1:0] row_first;
    logic [ROW_W-1:0] row_last;
  } stk_scrub_cfg_t;

  typedef struct packed {
    logic [CH_W-1:0]     channel;
    stk_line_loc_t       loc;
    stk_ecc_class_e      ecc_class;
    logic                missing;
    logic                scrub;
    logic                record;
    logic [COUNT4_W-1:0] errors;
    logic [COUNT4_W-1:0] erasures;
  } stk_elog_entry_t;

  // ---- Tenant counters ---------------------------------------------------------

  localparam int unsigned LATENCY_W = 16;

  // Read latency of one transaction, from acceptance to its last data beat
  typedef struct packed {
    logic                 valid;
    stk_tenant_t          tenant;
    logic [LATENCY_W-1:0] cycles;
  } stk_lat_sample_t;

  // One line admitted into a channel queue
  typedef struct packed {
    logic        valid;
    logic        write;
    stk_tenant_t tenant;
  } stk_bw_evt_t;

  // ---- Init table ------------------------------------------------------------

  typedef struct packed {
    logic [7:0]  mr_addr;
    logic [7:0]  mr_data;
    logic [15:0] wait_cycles;
  } stk_init_entry_t;

  // ---- AXI4 channels ---------------------------------------------------------

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
    logic [3:0]        region;
    logic [USER_W-1:0] user;
  } stk_axi_ax_t;

  typedef struct packed {
    stk_data_t data;
    stk_strb_t strb;
    logic      last;
  } stk_axi_w_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    stk_resp_e       resp;
  } stk_axi_b_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    stk_data_t       data;
    stk_resp_e       resp;
    logic            last;
  } stk_axi_r_t;

  typedef struct packed {
    logic        aw_valid;
    stk_axi_ax_t aw;
    logic        w_valid;
    stk_axi_w_t  w;
    logic        b_ready;
    logic        ar_valid;
    stk_axi_ax_t ar;
    logic        r_ready;
  } stk_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    stk_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    stk_axi_r_t r;
  } stk_axi_rsp_t;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // ---- Native port -----------------------------------------------------------

  typedef struct packed {
    logic                 valid;
    logic                 write;
    stk_line_addr_t       addr;
    logic [NAT_TAG_W-1:0] tag;
    stk_tenant_t          tenant;
    stk_data_t            data;
    stk_strb_t            strb;
    logic                 rsp_credit;
  } stk_nat_req_t;

  typedef enum logic [1:0] {
    NAT_OK     = 2'd0,
    NAT_POISON = 2'd1,
    NAT_DECERR = 2'd2
  } stk_nat_status_e;

  typedef struct packed {
    logic                 rd_credit;
    logic                 wr_credit;
    logic                 valid;
    logic                 write;
    logic [NAT_TAG_W-1:0] tag;
    stk_nat_status_e      status;
    stk_data_t            data;
  } stk_nat_rsp_t;

  // ---- APB -------------------------------------------------------------------

  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } stk_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } stk_apb_rsp_t;

  // ---- Helpers ---------------------------------------------------------------

  function automatic int unsigned stk_clog2(input int unsigned value);
    return (value <= 1) ? 1 : $clog2(value);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
