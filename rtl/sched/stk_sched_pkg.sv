// ============================================================================
// stk_sched_pkg.sv
// Scheduler entry kinds, phases and pick selects
// ============================================================================

package stk_sched_pkg;
  import stk_pkg::*;

  localparam int unsigned SEL_RESV = 0;
  localparam int unsigned SELECTS = 1;

  typedef logic [BANK_ID_W-1:0] bank_id_t;

  typedef enum logic [1:0] {
    KIND_READ  = 2'd0,
    KIND_WRITE = 2'd1,
    KIND_RMW   = 2'd2
  } kind_e;

  // PHASE_READ waits for the RD of a read or RMW, PHASE_WAIT for the old line
  // of an RMW and PHASE_WRITE for the WR of a write or merged RMW.
  typedef enum logic [1:0] {
    PHASE_READ  = 2'd0,
    PHASE_WAIT  = 2'd1,
    PHASE_WRITE = 2'd2
  } phase_e;

  typedef struct packed {
    kind_e            kind;
    bank_id_t         bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
  } stage_t;

endpackage
