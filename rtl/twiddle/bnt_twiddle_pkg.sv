package bnt_twiddle_pkg;

  import bnt_pkg::*;

  typedef enum logic [3:0] {
    TW_IDLE,
    TW_COMPARE,
    TW_DECIDE,
    TW_SQUARE,
    TW_LADDER,
    TW_STAGE_DRAIN,
    TW_COPY,
    TW_DRAIN,
    TW_DONE
  } tw_state_e;

  // multiplier operands
  typedef enum logic [1:0] {
    OPA_TABLE = 2'd0,
    OPA_ONE   = 2'd1,
    OPA_START = 2'd2,
    OPA_POWER = 2'd3
  } opa_sel_e;

  typedef enum logic {
    OPB_POWER = 1'b0,
    OPB_ONE   = 1'b1
  } opb_sel_e;

  // cycles from an issue to the first issue that may read its result: two read cycles, the
  // operand register, the multiplier and the write
  localparam int unsigned TW_DEP_GAP = TW_RD_LATENCY + 1 + MUL_LATENCY + 1;

endpackage
