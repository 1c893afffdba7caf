package bnt_msm_pkg;

  import bnt_pkg::*;

  // base field, curve and scalars
  localparam int unsigned MSM_MAX_W = 384;
  localparam logic [MSM_MAX_W-1:0] BLS_BASE_Q =
      384'h1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab;
  localparam int unsigned BLS_CURVE_B = 4;
  localparam int unsigned SCALAR_W = 256;
  localparam logic [SCALAR_W-1:0] BLS_SCALAR_R = BLS_P;

  // pipeline latencies, identical at every field width
  localparam int unsigned MSM_MUL_LATENCY = 40;
  localparam int unsigned PADD_LATENCY = 89;
  localparam int unsigned BUCKET_RD_LATENCY = 2;

  // parameter limits
  localparam int unsigned WINDOW_BITS_MAX = 12;
  localparam int unsigned WINDOWS_PER_PASS_MAX = 4;
  localparam int unsigned REDUCE_SEGMENTS_MAX = 32;
  localparam int unsigned BUCKET_W = WINDOW_BITS_MAX - 1;
  localparam int unsigned PASS_WINDOW_W = $clog2(WINDOWS_PER_PASS_MAX);
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned PASS_W = 7;

  // jobs
  localparam int unsigned MSM_LOG_N_MAX = 26;
  localparam int unsigned MSM_N_W = MSM_LOG_N_MAX + 1;
  localparam int unsigned MSM_INDEX_W = MSM_LOG_N_MAX;
  localparam int unsigned MSM_DESC_BYTES = 64;
  localparam int unsigned MSM_DESC_W = MSM_DESC_BYTES * 8;
  localparam logic [7:0] MSM_OPCODE = 8'h01;

  // memory formats
  localparam int unsigned POINT_BYTES = 128;
  localparam int unsigned POINT_BEATS = 2;
  localparam int unsigned POINT_INF_BIT = 384;
  localparam int unsigned SCALAR_BYTES = 32;
  localparam int unsigned RESULT_BYTES = 192;
  localparam int unsigned RESULT_BEATS = 3;

  // chunks of the loader
  localparam int unsigned CHUNK_POINTS = 16;
  localparam int unsigned CHUNK_SLOTS = 8;
  localparam int unsigned CHUNK_SLOT_W = $clog2(CHUNK_SLOTS);
  localparam int unsigned CHUNK_SCALAR_BEATS = CHUNK_POINTS * SCALAR_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned CHUNK_POINT_BEATS = CHUNK_POINTS * POINT_BEATS;
  localparam int unsigned CHUNK_BEAT_W = $clog2(CHUNK_POINT_BEATS);
  localparam int unsigned CHUNK_INDEX_W = MSM_INDEX_W - $clog2(CHUNK_POINTS);

  // read ids, descriptor fetches on the last one
  localparam logic [AXI_ID_W-1:0] MSM_DESC_ID = '1;
  localparam int unsigned MSM_DATA_IDS = (1 << AXI_ID_W) - 1;
  localparam int unsigned MSM_MAX_BURST_BEATS = 32;

  // scheduler
  localparam int unsigned RETRY_DEPTH = 32;

  // descriptor image, bit offsets in the 64-byte beat
  localparam int unsigned MSM_DESC_CTRL_LSB = 0;
  localparam int unsigned MSM_DESC_STATUS_LSB = 32;
  localparam int unsigned MSM_DESC_ERR_ADDR_LSB = 64;
  localparam int unsigned MSM_DESC_ERR_INDEX_LSB = 128;
  localparam int unsigned MSM_DESC_N_LSB = 160;
  localparam int unsigned MSM_DESC_POINTS_LSB = 192;
  localparam int unsigned MSM_DESC_SCALARS_LSB = 256;
  localparam int unsigned MSM_DESC_RESULT_LSB = 320;
  localparam int unsigned MSM_DESC_RESERVED_LSB = 384;
  localparam int unsigned MSM_CTRL_IRQ_BIT = 8;

  // the status write covers bytes 4 to 19 of the descriptor
  localparam logic [AXI_STRB_W-1:0] MSM_STATUS_STRB = AXI_STRB_W'(64'h00000000_000ffff0);

  // adder tags
  typedef enum logic [1:0] {
    PADD_ACCUMULATE = 2'd0,
    PADD_REDUCE     = 2'd1,
    PADD_COMBINE    = 2'd2,
    PADD_UNUSED     = 2'd3
  } padd_kind_e;

  localparam int unsigned PADD_TARGET_W = 14;

  // accumulate targets are bucket addresses {window in pass, bucket}
  typedef struct packed {
    padd_kind_e               kind;
    logic [PADD_TARGET_W-1:0] target;
  } padd_tag_t;

  localparam int unsigned PADD_TAG_W = $bits(padd_tag_t);

  typedef struct packed {
    logic                  irq;
    logic [MSM_N_W-1:0]    n;
    logic [AXI_ADDR_W-1:0] points;
    logic [AXI_ADDR_W-1:0] scalars;
    logic [AXI_ADDR_W-1:0] result;
  } msm_desc_t;

  typedef struct packed {
    status_code_e           code;
    logic                   axi_write;
    logic [1:0]             axi_resp;
    logic                   bad_point;
    logic                   bad_scalar;
    logic [MSM_INDEX_W-1:0] index;
    logic [AXI_ADDR_W-1:0]  err_addr;
  } msm_status_t;

  // job handed from the queue to the controller
  typedef struct packed {
    logic [RING_IDX_W-1:0] ring_index;
    msm_desc_t             desc;
  } msm_job_t;

  // chunk read of the loader, split at 4 KiB by the dma
  typedef enum logic {
    CHUNK_SCALARS = 1'b0,
    CHUNK_POINTS_KIND = 1'b1
  } chunk_kind_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   addr;
    logic [CHUNK_BEAT_W:0]   beats;
    logic [CHUNK_SLOT_W-1:0] slot;
    chunk_kind_e             kind;
  } chunk_req_t;

  // one returned beat, placed by its offset from the start of the request
  typedef struct packed {
    logic [CHUNK_SLOT_W-1:0] slot;
    chunk_kind_e             kind;
    logic [CHUNK_BEAT_W-1:0] beat;
    logic                    error;
    logic [AXI_DATA_W-1:0]   data;
  } chunk_beat_t;

  // first failing burst of a job
  typedef struct packed {
    logic                  write;
    logic [1:0]            resp;
    logic [AXI_ADDR_W-1:0] addr;
  } axi_error_t;

  function automatic msm_desc_t msm_desc_decode(input logic [MSM_DESC_W-1:0] raw);
    msm_desc_t d;
    d.irq     = raw[MSM_DESC_CTRL_LSB+MSM_CTRL_IRQ_BIT];
    d.n       = raw[MSM_DESC_N_LSB+:MSM_N_W];
    d.points  = raw[MSM_DESC_POINTS_LSB+:AXI_ADDR_W];
    d.scalars = raw[MSM_DESC_SCALARS_LSB+:AXI_ADDR_W];
    d.result  = raw[MSM_DESC_RESULT_LSB+:AXI_ADDR_W];
    return d;
  endfunction

  // every rule of a bad descriptor, which leaves the fields written by the block unread
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic msm_desc_bad(input logic [MSM_DESC_W-1:0] raw);
    logic [31:0] ctrl;
    logic [31:0] n;
    ctrl = raw[MSM_DESC_CTRL_LSB+:32];
    n = raw[MSM_DESC_N_LSB+:32];
    return ctrl[7:0] != MSM_OPCODE || ctrl[31:MSM_CTRL_IRQ_BIT+1] != '0 ||
        raw[MSM_DESC_W-1:MSM_DESC_RESERVED_LSB] != '0 || n == '0 ||
        n > (32'd1 << MSM_LOG_N_MAX) || raw[MSM_DESC_POINTS_LSB+:7] != '0 ||
        raw[MSM_DESC_SCALARS_LSB+:6] != '0 || raw[MSM_DESC_RESULT_LSB+:8] != '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // status words at descriptor bytes 4 to 19, placed in the descriptor beat
  function automatic logic [AXI_DATA_W-1:0] msm_status_beat(input msm_status_t s);
    logic [AXI_DATA_W-1:0] beat;
    beat = '0;
    beat[MSM_DESC_STATUS_LSB+:32] = {25'd0, s.axi_resp, s.axi_write, s.code};
    beat[MSM_DESC_ERR_ADDR_LSB+:AXI_ADDR_W] = s.err_addr;
    beat[MSM_DESC_ERR_INDEX_LSB+:32] = {s.bad_point, s.bad_scalar, 4'd0, s.index};
    return beat;
  endfunction

  // derived constants, evaluated at elaboration only

  function automatic int unsigned msm_scalar_bits(input logic [SCALAR_W-1:0] modulus);
    int unsigned bits;
    bits = 0;
    for (int i = 0; i < SCALAR_W; i++) begin
      if (modulus[i]) bits = i + 1;
    end
    return bits;
  endfunction

  // one window more than the scalar needs, so the top window never carries out
  function automatic int unsigned msm_windows(input logic [SCALAR_W-1:0] modulus,
                                              input int unsigned window_bits);
    return (msm_scalar_bits(modulus) + window_bits) / window_bits;
  endfunction

  function automatic int unsigned msm_buckets(input int unsigned window_bits);
    return 1 << (window_bits - 1);
  endfunction

  function automatic int unsigned msm_passes(input logic [SCALAR_W-1:0] modulus,
                                             input int unsigned window_bits,
                                             input int unsigned windows_per_pass);
    return (msm_windows(modulus, window_bits) + windows_per_pass - 1) / windows_per_pass;
  endfunction

  // 2^width mod q, the montgomery form of one
  function automatic logic [MSM_MAX_W-1:0] msm_r_mod(input logic [MSM_MAX_W-1:0] q,
                                                     input int unsigned width);
    logic [MSM_MAX_W:0] x;
    x = (MSM_MAX_W + 1)'(1);
    for (int i = 0; i < 2 * MSM_MAX_W; i++) begin
      if (i < width) begin
        x = x << 1;
        if (x >= {1'b0, q}) x = x - {1'b0, q};
      end
    end
    return x[MSM_MAX_W-1:0];
  endfunction

endpackage
