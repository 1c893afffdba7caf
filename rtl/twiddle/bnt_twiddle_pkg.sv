package bnt_twiddle_pkg;

  import bnt_pkg::*;

  // table build states
  typedef enum logic [3:0] {
    TW_IDLE,
    TW_COMPARE,
    TW_DECIDE,
    TW_SQUARE,
    TW_LADDER,
    TW_STAGE_DRAIN,
    TW_COPY,
    TW_DRAIN,
    TW_DONE,
    TW_STREAM,
    TW_CANCEL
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

  // factor stream
  typedef enum logic [2:0] {
    STREAM_IDLE,
    STREAM_COSET,
    STREAM_SQUARE,
    STREAM_BASE,
    STREAM_UPDATE,
    STREAM_ROUND,
    STREAM_DRAIN,
    STREAM_READY
  } stream_state_e;

  typedef enum logic [2:0] {
    SA_TABLE = 3'd0,
    SA_ONE   = 3'd1,
    SA_START = 3'd2,
    SA_POWER = 3'd3,
    SA_STEP  = 3'd4
  } stream_opa_e;

  typedef enum logic [1:0] {
    SB_ONE   = 2'd0,
    SB_POWER = 2'd1,
    SB_STEP  = 2'd2
  } stream_opb_e;

  // Power memory slots, eight each, indexed by transform. The ladder powers alternate between
  // the two ping slots from round to round.
  localparam int unsigned POWER_ADDR_W = 6;
  localparam logic [2:0] SLOT_PING0 = 3'd0;
  localparam logic [2:0] SLOT_PING1 = 3'd1;
  localparam logic [2:0] SLOT_OMEGA = 3'd2;
  localparam logic [2:0] SLOT_BASE = 3'd3;
  localparam logic [2:0] SLOT_COSET_BASE = 3'd4;
  localparam logic [2:0] SLOT_COSET = 3'd5;

  typedef struct packed {
    logic                    power_write;
    logic                    step_capture;
    logic                    start_capture;
    logic [POWER_ADDR_W-1:0] power_addr;
  } stream_tag_t;

endpackage
