package bnt_tb_pkg;

  // bus widths
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int AXI_ID_W = 5;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_SIZE_W = 3;
  localparam int AXI_BURST_W = 2;
  localparam int AXI_RESP_W = 2;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int CYCLE_W = 64;

  // memory traffic rules
  localparam int BEAT_SHIFT = 6;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_BURST_BEATS = 16;
  localparam int MAX_READS_OUTSTANDING = 32;
  localparam int DESC_SHIFT = 7;
  localparam int DESC_FETCH_BEATS = 2;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = AXI_SIZE_W'(BEAT_SHIFT);
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [AXI_ID_W-1:0] DESC_FETCH_ID = 5'd31;
  localparam logic [AXI_STRB_W-1:0] STRB_ALL = '1;
  localparam logic [AXI_STRB_W-1:0] STRB_STATUS = 64'h0000_0000_0000_fff0;

  // stall counters, in register order
  localparam int STALL_CHANNELS = 5;
  localparam int STALL_AR = 0;
  localparam int STALL_R = 1;
  localparam int STALL_AW = 2;
  localparam int STALL_W = 3;
  localparam int STALL_B = 4;
  localparam logic [APB_ADDR_W-1:0] PERF_CTRL = 12'h074;
  localparam logic [APB_ADDR_W-1:0] PERF_STALL_AR_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] PERF_STALL_STRIDE = 12'h008;

  typedef logic [AXI_ID_W-1:0] id_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_LEN_W-1:0] len_t;
  typedef logic [AXI_RESP_W-1:0] resp_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // memory model records
  typedef struct packed {
    id_t    id;
    addr_t  addr;
    len_t   len;
    resp_t  resp;
    logic [31:0] tag;
    cycle_t due;
    cycle_t issued;
    logic [AXI_LEN_W:0] beat;
  } read_burst_t;

  typedef struct packed {
    id_t    id;
    addr_t  addr;
    len_t   len;
    resp_t  resp;
    cycle_t issued;
    logic [31:0] delay;
  } write_addr_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } write_beat_t;

  typedef struct packed {
    id_t    id;
    addr_t  addr;
    len_t   len;
    resp_t  resp;
    logic   status;
    cycle_t due;
    cycle_t issued;
    logic [31:0] tag;
  } write_resp_t;

  typedef struct packed {
    addr_t lo;
    addr_t hi;
    logic write;
    resp_t resp;
    logic [31:0] skip;
    logic [31:0] delay;
  } error_rule_t;

  typedef struct packed {
    addr_t lo;
    addr_t hi;
    logic write;
    logic [31:0] cycles;
  } delay_rule_t;

  // an error response as the block took it
  typedef struct packed {
    cycle_t arrived;
    cycle_t issued;
    logic   write;
    addr_t  addr;
    len_t   len;
    resp_t  resp;
  } error_event_t;

  // writes that touch the first range must all have their responses before the first write
  // that touches the second range is issued
  typedef struct packed {
    addr_t first_lo;
    addr_t first_hi;
    addr_t later_lo;
    addr_t later_hi;
    logic [31:0] first_writes;
    logic [31:0] first_open;
    logic [31:0] later_writes;
    logic [31:0] violations;
    cycle_t first_done;
    cycle_t later_start;
  } order_rule_t;

  typedef struct packed {
    addr_t first;
    addr_t count;
    addr_t key;
  } region_t;

endpackage
