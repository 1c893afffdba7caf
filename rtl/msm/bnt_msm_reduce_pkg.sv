package bnt_msm_reduce_pkg;

  import bnt_msm_pkg::*;

  // where an operand comes from
  typedef enum logic [2:0] {
    SOURCE_A      = 3'd0,
    SOURCE_B      = 3'd1,
    SOURCE_C      = 3'd2,
    SOURCE_BUCKET = 3'd3,
    SOURCE_WINDOW = 3'd4
  } source_e;

  // where a sum goes, in the top bits of the adder tag's target
  typedef enum logic [1:0] {
    DEST_A      = 2'd0,
    DEST_B      = 2'd1,
    DEST_C      = 2'd2,
    DEST_WINDOW = 2'd3
  } dest_e;

  localparam int unsigned DEST_ADDR_W = PADD_TARGET_W - $bits(dest_e);

  typedef struct packed {
    dest_e                  dest;
    logic [DEST_ADDR_W-1:0] addr;
  } reduce_target_t;

  // operands and destination of one addition
  typedef struct packed {
    padd_kind_e     kind;
    source_e        p1_source;
    logic           p1_identity;
    source_e        p2_source;
    logic           p2_identity;
    reduce_target_t target;
  } reduce_operand_t;

  // one addition with its reads, at most one per RAM
  typedef struct packed {
    reduce_operand_t                   operand;
    logic                              a_read;
    logic [DEST_ADDR_W-1:0]            a_addr;
    logic                              b_read;
    logic [DEST_ADDR_W-1:0]            b_addr;
    logic                              c_read;
    logic [DEST_ADDR_W-1:0]            c_addr;
    logic                              bucket_read;
    logic [BUCKET_W+PASS_WINDOW_W-1:0] bucket_addr;
    logic                              window_read;
    logic [WINDOW_W-1:0]               window_addr;
  } reduce_issue_t;

endpackage
