// ============================================================================
// stk_rfm_pkg.sv
// Refresh-management registers, events and widths
// ============================================================================

package stk_rfm_pkg;

  import stk_pkg::*;

  // ---- Widths ----------------------------------------------------------------

  localparam int unsigned RAA_W = 16;
  localparam int unsigned EST_W = 22;
  localparam int unsigned PROG_W = 17;
  localparam int unsigned THRESHOLD_W = 16;
  localparam int unsigned SLACK_W = 8;
  localparam int unsigned WINDOW_LOG2_W = 4;
  localparam int unsigned REF_COUNT_W = 15;
  localparam int unsigned RADIUS_W = 2;
  localparam int unsigned TENANT_COUNT_W = 32;

  localparam logic [RAA_W-1:0] RAA_MAX = '1;

  // The stack's own activation limit. RAA_MMT may not be set above it, and
  // init brings every bank down from it after a reset.
  localparam logic [RAA_W-1:0] RAA_STACK_LIMIT = 16'd1024;
  localparam logic [EST_W-1:0] EST_MAX = '1;
  localparam logic [PROG_W-1:0] PROG_MAX = '1;

  // ---- Live register values ----------------------------------------------------
  // threshold_slack is TRACK_THRESHOLD + TRACK_SLACK, kept beside the two so
  // that the hold compare needs no adder. window_restart is a one-cycle pulse
  // after an accepted TRACK_WINDOW write.

  typedef struct packed {
    logic                     enable;
    logic [RAA_W-1:0]         raa_imt;
    logic [RAA_W-1:0]         raa_mmt;
    logic [RAA_W-1:0]         raa_ref_dec;
    logic [RAA_W-1:0]         raa_rfm_dec;
    logic [THRESHOLD_W-1:0]   threshold;
    logic [SLACK_W-1:0]       slack;
    logic [PROG_W-1:0]        threshold_slack;
    logic [WINDOW_LOG2_W-1:0] window_log2;
    logic                     window_restart;
  } stk_rfm_regs_t;

  localparam stk_rfm_regs_t RFM_REGS_RESET = '{
      enable          : 1'b1,
      raa_imt         : 16'd64,
      raa_mmt         : 16'd192,
      raa_ref_dec     : 16'd32,
      raa_rfm_dec     : 16'd64,
      threshold       : 16'd1024,
      slack           : 8'd64,
      threshold_slack : 17'd1088,
      window_log2     : 4'd13,
      window_restart  : 1'b0
  };

  localparam logic [RADIUS_W-1:0] RADIUS_RESET = 2'd1;

  // ---- Events of one channel ---------------------------------------------------
  // act and rfm_trigger belong to the cycle of the ACT, drfm_trigger and
  // est_saturated to the cycle after it.

  typedef struct packed {
    logic        valid;
    stk_tenant_t tenant;
  } stk_rfm_tenant_evt_t;

  typedef struct packed {
    stk_rfm_tenant_evt_t act;
    stk_rfm_tenant_evt_t rfm_trigger;
    stk_rfm_tenant_evt_t drfm_trigger;
    logic                raa_saturated;
    logic                est_saturated;
  } stk_rfm_evt_t;

  // ---- Register offsets ----------------------------------------------------------

  localparam logic [11:0] RFM_ID              = 12'h000;
  localparam logic [11:0] RFM_CONFIG          = 12'h004;
  localparam logic [11:0] RFM_CTRL            = 12'h008;
  localparam logic [11:0] RFM_STATUS          = 12'h00C;
  localparam logic [11:0] RFM_IRQ_STATUS      = 12'h010;
  localparam logic [11:0] RFM_IRQ_ENABLE      = 12'h014;
  localparam logic [11:0] RFM_SAT_STATUS      = 12'h018;
  localparam logic [11:0] RFM_TENANT_STATUS   = 12'h01C;
  localparam logic [11:0] RFM_RAA_IMT         = 12'h020;
  localparam logic [11:0] RFM_RAA_MMT         = 12'h024;
  localparam logic [11:0] RFM_RAA_REF_DEC     = 12'h028;
  localparam logic [11:0] RFM_RAA_RFM_DEC     = 12'h02C;
  localparam logic [11:0] RFM_TRACK_THRESHOLD = 12'h030;
  localparam logic [11:0] RFM_TRACK_SLACK     = 12'h034;
  localparam logic [11:0] RFM_TRACK_WINDOW    = 12'h038;
  localparam logic [11:0] RFM_BLAST_RADIUS    = 12'h03C;
  localparam logic [11:0] RFM_CNT_CTRL        = 12'h040;
  localparam logic [11:0] RFM_DRFM_LIMIT      = 12'h080;
  localparam logic [11:0] RFM_TENANT_COUNTS   = 12'h100;
  localparam logic [11:0] RFM_RAA_COUNT       = 12'h200;
  localparam logic [11:0] RFM_HOLD            = 12'h300;

  localparam logic [31:0] RFM_ID_VALUE = 32'h5246_4D01;

  localparam int unsigned IRQ_TENANT_LIMIT = 0;
  localparam int unsigned IRQ_RAA_SATURATED = 1;
  localparam int unsigned IRQ_TRACK_SATURATED = 2;
  localparam int unsigned IRQ_BITS = 3;

endpackage
