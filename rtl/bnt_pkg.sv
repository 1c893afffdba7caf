package bnt_pkg;

  // field
  localparam int unsigned SLOT_W = 256;
  localparam int unsigned SLOT_BYTES = SLOT_W / 8;
  localparam logic [255:0] BLS_P =
      256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001;
  localparam logic [255:0] BLS_Q =
      256'h3d443ab0d7bf2839181b2c170004ec0653ba5bfffffe5bfdfffffffeffffffff;
  localparam int unsigned MAX_LOG_N_LIMIT = 24;
  localparam int unsigned LOG_N_W = 5;

  // pipeline latencies, identical at every field width
  localparam int unsigned MUL_LATENCY = 34;
  localparam int unsigned LANE_LATENCY = MUL_LATENCY + 15;
  localparam int unsigned SPAD_RD_LATENCY = 2;
  localparam int unsigned TW_RD_LATENCY = 2;

  // bus
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned ELEMS_PER_BEAT = AXI_DATA_W / SLOT_W;
  localparam logic [AXI_ID_W-1:0] DESC_TAG = '1;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // jobs
  localparam int unsigned JOB_ID_W = 2;
  localparam int unsigned JOB_SLOTS = 1 << JOB_ID_W;
  localparam int unsigned JOBS_IN_FLIGHT = 3;
  localparam int unsigned DESC_BYTES = 128;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned INDEX_W = 24;

  typedef enum logic [1:0] {
    OP_FORWARD   = 2'd0,
    OP_INVERSE   = 2'd1,
    OP_POINTWISE = 2'd2,
    OP_RESERVED  = 2'd3
  } opcode_e;

  typedef enum logic [3:0] {
    ST_PENDING       = 4'd0,
    ST_DONE          = 4'd1,
    ST_BAD_ROOT      = 4'd2,
    ST_NON_CANONICAL = 4'd3,
    ST_AXI_ERROR     = 4'd4,
    ST_ABORTED       = 4'd5,
    ST_BAD_DESC      = 4'd6
  } status_code_e;

  typedef struct packed {
    opcode_e               opcode;
    logic                  coset;
    logic                  layout;
    logic [LOG_N_W-1:0]    log_n;
    logic                  irq;
    logic [AXI_ADDR_W-1:0] src;
    logic [AXI_ADDR_W-1:0] dst;
    logic [AXI_ADDR_W-1:0] src2;
    logic [SLOT_W-1:0]     root;
    logic [SLOT_W-1:0]     coset_gen;
  } desc_t;

  typedef struct packed {
    status_code_e          code;
    logic                  axi_write;
    logic [1:0]            axi_resp;
    logic [INDEX_W-1:0]    index;
    logic [AXI_ADDR_W-1:0] err_addr;
  } job_status_t;

  // job handed from the command queue to the sequencer
  typedef struct packed {
    logic [JOB_ID_W-1:0]  slot;
    desc_t                desc;
    logic [JOB_SLOTS-1:0] wait_load;
    logic [JOB_SLOTS-1:0] wait_store;
  } job_t;

  // four-step column tiles are eight elements (256 bytes) wide
  localparam int unsigned TILE_LOG_W = 3;
  localparam int unsigned SPAD_BASE_W = 12;

  // dma transfer between memory and a scratchpad or twiddle buffer. a tile transfer moves
  // 2^log_rows rows of 2^(TILE_LOG_W - tile_shrink) elements at a pitch of 2^log_pitch
  // elements. element j of row r is placed at scratchpad address spad_base + {j, r}, or at
  // spad_base + {rev(r), rev(j)} when bitrev is also set, which transposes a square group
  // for the bit-reversal pass.
  typedef struct packed {
    logic [JOB_ID_W-1:0]    slot;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [LOG_N_W-1:0]     log_n;
    logic                   buf_sel;
    logic                   to_twiddle;
    logic                   bitrev;
    logic                   tile;
    logic [LOG_N_W-1:0]     log_rows;
    logic [LOG_N_W-1:0]     log_pitch;
    logic [1:0]             tile_shrink;
    logic [SPAD_BASE_W-1:0] spad_base;
    logic [INDEX_W-1:0]     index_base;
  } dma_req_t;

  // first_error marks the transfer that holds the first error response of its job
  typedef struct packed {
    logic [JOB_ID_W-1:0] slot;
    logic                first_error;
    job_status_t         status;
  } dma_done_t;

  // twiddle table build
  typedef struct packed {
    logic [JOB_ID_W-1:0] slot;
    logic [SLOT_W-1:0]   root;
    logic [LOG_N_W-1:0]  log_n;
    logic                stage_buf;
    logic                factor_en;
    logic                factor_buf;
    logic [SLOT_W-1:0]   factor_start;
    logic [SLOT_W-1:0]   factor_step;
    logic                factor_bitrev;
    logic [LOG_N_W-1:0]  pre_squares;
    logic                stream_en;
    logic [LOG_N_W-1:0]  stream_squares;
    logic [LOG_N_W-1:0]  stream_log_wrap;
    logic [LOG_N_W-1:0]  stream_log_batches;
    // for a four-step coset the factor table goes to the stage buffer from entry
    // 2^(LOG_ONCHIP-1) with factor_step squared factor_squares times, and the stream multiplies
    // the start of column J by factor_step^J. factor_start goes to the stream when there is
    // one, and the table then starts at one.
    logic                factor_in_stage;
    logic [LOG_N_W-1:0]  factor_squares;
    logic                stream_coset;
  } tw_req_t;

  // compute pass over one scratchpad buffer
  typedef struct packed {
    logic [JOB_ID_W-1:0] slot;
    logic                buf_sel;
    logic [LOG_N_W-1:0]  log_n;
    logic [LOG_N_W-1:0]  log_m;
    logic                dif;
    logic                pre_scale;
    logic                post_scale;
    logic                skip_stages;
    logic                scale_table;
    logic [SLOT_W-1:0]   scale_const;
    logic                stage_buf;
    logic                factor_buf;
    logic                factor_wait;
    // coset scale passes before or after the stages, factor of element a at stage buffer
    // entry 2^(LOG_ONCHIP-1) + (a mod 2^log_m)
    logic                coset_pre;
    logic                coset_post;
  } cmp_req_t;

  typedef enum logic [1:0] {
    LANE_DIT   = 2'd0,
    LANE_DIF   = 2'd1,
    LANE_SCALE = 2'd2
  } lane_mode_e;

  // descriptor image, little-endian bytes of the two beats
  localparam int unsigned DESC_CTRL_LSB = 0;
  localparam int unsigned DESC_STATUS_LSB = 32;
  localparam int unsigned DESC_ERR_ADDR_LSB = 64;
  localparam int unsigned DESC_SRC_LSB = 128;
  localparam int unsigned DESC_DST_LSB = 192;
  localparam int unsigned DESC_SRC2_LSB = 256;
  localparam int unsigned DESC_ROOT_LSB = 512;
  localparam int unsigned DESC_GEN_LSB = 768;

  function automatic desc_t desc_decode(input logic [DESC_W-1:0] raw);
    desc_t d;
    d.opcode    = opcode_e'(raw[DESC_CTRL_LSB+:2]);
    d.coset     = raw[DESC_CTRL_LSB+2];
    d.layout    = raw[DESC_CTRL_LSB+3];
    d.log_n     = raw[DESC_CTRL_LSB+4+:LOG_N_W];
    d.irq       = raw[DESC_CTRL_LSB+9];
    d.src       = raw[DESC_SRC_LSB+:AXI_ADDR_W];
    d.dst       = raw[DESC_DST_LSB+:AXI_ADDR_W];
    d.src2      = raw[DESC_SRC2_LSB+:AXI_ADDR_W];
    d.root      = raw[DESC_ROOT_LSB+:SLOT_W];
    d.coset_gen = raw[DESC_GEN_LSB+:SLOT_W];
    return d;
  endfunction

  // status word at descriptor byte 4, error address at byte 8
  function automatic logic [31:0] status_word(input job_status_t s);
    return {s.index, 1'b0, s.axi_resp, s.axi_write, s.code};
  endfunction

  // the upper half is formed for both carries because a 64-bit add does not fit the cycle
  localparam int unsigned ADDR_HALF_W = AXI_ADDR_W / 2;

  function automatic logic [AXI_ADDR_W-1:0] addr_add(input logic [AXI_ADDR_W-1:0] a,
                                                     input logic [AXI_ADDR_W-1:0] b);
    logic [  ADDR_HALF_W:0] low;
    logic [ADDR_HALF_W-1:0] high;
    logic [ADDR_HALF_W-1:0] high_carry;
    low = {1'b0, a[ADDR_HALF_W-1:0]} + {1'b0, b[ADDR_HALF_W-1:0]};
    high = a[AXI_ADDR_W-1:ADDR_HALF_W] + b[AXI_ADDR_W-1:ADDR_HALF_W];
    high_carry = a[AXI_ADDR_W-1:ADDR_HALF_W] + b[AXI_ADDR_W-1:ADDR_HALF_W] + 1'b1;
    return {low[ADDR_HALF_W] ? high_carry : high, low[ADDR_HALF_W-1:0]};
  endfunction

  // constant arithmetic, evaluated at elaboration only

  function automatic logic [255:0] field_mask(input int unsigned width);
    logic [255:0] m;
    m = '0;
    for (int i = 0; i < 256; i++) begin
      if (i < width) m[i] = 1'b1;
    end
    return m;
  endfunction

  function automatic logic [255:0] mod_double(input logic [255:0] x, input logic [255:0] p);
    logic [256:0] t;
    t = {x, 1'b0};
    if (t >= {1'b0, p}) t = t - {1'b0, p};
    return t[255:0];
  endfunction

  // 2^k mod p
  function automatic logic [255:0] pow2_mod(input int unsigned k, input logic [255:0] p);
    logic [255:0] x;
    x = 256'd1;
    for (int i = 0; i < 512; i++) begin
      if (i < k) x = mod_double(x, p);
    end
    return x;
  endfunction

  function automatic logic [255:0] r_mod_p(input logic [255:0] p, input int unsigned width);
    return pow2_mod(width, p);
  endfunction

  // montgomery form of -1
  function automatic logic [255:0] mont_minus_one(input logic [255:0] p, input int unsigned width);
    return p - r_mod_p(p, width);
  endfunction

  // montgomery form of 2^-n, which is 2^(width-n) mod p
  function automatic logic [255:0] mont_inv_pow2(input logic [255:0] p, input int unsigned width,
                                                 input int unsigned n);
    return pow2_mod(width - n, p);
  endfunction

  function automatic logic [MAX_LOG_N_LIMIT:0][255:0] ninv_table(input logic [255:0] p,
                                                                 input int unsigned width);
    logic [MAX_LOG_N_LIMIT:0][255:0] t;
    for (int n = 0; n <= MAX_LOG_N_LIMIT; n++) begin
      t[n] = mont_inv_pow2(p, width, n);
    end
    return t;
  endfunction

  function automatic int unsigned two_adicity(input logic [255:0] p);
    logic [255:0] x;
    int unsigned k;
    x = p - 256'd1;
    k = 0;
    for (int i = 0; i < 256; i++) begin
      if (x[i] == 1'b0 && k == i) k = i + 1;
    end
    return k;
  endfunction

  function automatic int unsigned max_log_n(input logic [255:0] p, input int unsigned log_onchip);
    int unsigned m;
    m = MAX_LOG_N_LIMIT;
    if (two_adicity(p) < m) m = two_adicity(p);
    if (3 * log_onchip - 6 < m) m = 3 * log_onchip - 6;
    return m;
  endfunction

  // multiplier constants

  // widest field of any multiplier build, and the width of the modulus and its constants
  localparam int unsigned MUL_MAX_W = 384;
  localparam int unsigned MUL_DOUBLE_W = 2 * MUL_MAX_W;

  localparam int unsigned MUL_TREE_LEVELS_PER_STAGE = 4;
  localparam int unsigned MUL_ADD_W = 64;
  // cut the leaf operand and leaf product adds into chunks of at most this many bits.
  // synthesis builds adds that nearly fit a stage as ripple chains.
  localparam int unsigned MUL_LEAF_ADD_W = 48;
  localparam int unsigned MUL_SPLIT_LEVELS = 3;
  localparam int unsigned MUL_DIGITS = 1 << MUL_SPLIT_LEVELS;
  localparam int unsigned MUL_LEAVES = 27;
  localparam int unsigned MUL_TERMS = 8;
  localparam int unsigned MUL_PRODUCT_ROWS = 125;
  localparam int unsigned MUL_ROUND_MIN_K = 8;

  function automatic logic [MUL_MAX_W-1:0] mul_mask(input int unsigned width);
    return ~({MUL_MAX_W{1'b1}} << width);
  endfunction

  // -p^-1 mod 2^width, newton iteration doubles the correct bits each round
  function automatic logic [MUL_MAX_W-1:0] mont_q(input logic [MUL_MAX_W-1:0] p,
                                                  input int unsigned width);
    logic [MUL_MAX_W-1:0] inv;
    inv = 1;
    for (int i = 0; i < 9; i++) begin
      inv = inv * (2 - p * inv);
    end
    return (~inv + 1) & mul_mask(width);
  endfunction

  // non-adjacent form digits, value = sum(pos) - sum(neg)
  function automatic logic [MUL_MAX_W:0] csd_pos(input logic [MUL_MAX_W-1:0] x);
    logic [MUL_MAX_W+1:0] k;
    logic [  MUL_MAX_W:0] pos;
    k   = {2'b00, x};
    pos = '0;
    for (int i = 0; i <= MUL_MAX_W; i++) begin
      if (k[0]) begin
        if (k[1]) k = k + 1;
        else begin
          pos[i] = 1'b1;
          k = k - 1;
        end
      end
      k = k >> 1;
    end
    return pos;
  endfunction

  function automatic logic [MUL_MAX_W:0] csd_neg(input logic [MUL_MAX_W-1:0] x);
    logic [MUL_MAX_W+1:0] k;
    logic [  MUL_MAX_W:0] neg;
    k   = {2'b00, x};
    neg = '0;
    for (int i = 0; i <= MUL_MAX_W; i++) begin
      if (k[0]) begin
        if (k[1]) begin
          neg[i] = 1'b1;
          k = k + 1;
        end else k = k - 1;
      end
      k = k >> 1;
    end
    return neg;
  endfunction

  function automatic int unsigned csd_count(input logic [MUL_MAX_W:0] digits);
    int unsigned c;
    c = 0;
    for (int i = 0; i <= MUL_MAX_W; i++) c += int'(digits[i]);
    return c;
  endfunction

  function automatic int unsigned mul_tree_rows(input int unsigned rows, input int unsigned level);
    int unsigned n;
    n = rows;
    for (int i = 0; i < 64; i++) begin
      if (i < level && n > 2) n = 2 * (n / 3) + n % 3;
    end
    return n;
  endfunction

  function automatic int unsigned mul_tree_levels(input int unsigned rows);
    int unsigned levels;
    levels = 0;
    for (int i = 0; i < 64; i++) begin
      if (mul_tree_rows(rows, i) > 2) levels = i + 1;
    end
    return levels;
  endfunction

  function automatic int unsigned mul_tree_stages(input int unsigned rows);
    return (mul_tree_levels(rows) + MUL_TREE_LEVELS_PER_STAGE - 1) / MUL_TREE_LEVELS_PER_STAGE;
  endfunction

  function automatic int unsigned mul_add_stages(input int unsigned width,
                                                 input int unsigned chunk = MUL_ADD_W);
    return (width + chunk - 1) / chunk;
  endfunction

  function automatic int unsigned mul_leaf_w(input int unsigned width);
    return width / 8 + MUL_SPLIT_LEVELS;
  endfunction

  // set bits of digits below position
  function automatic int unsigned mul_digits_below(input logic [MUL_MAX_W:0] digits,
                                                   input int unsigned position);
    int unsigned n;
    n = 0;
    for (int i = 0; i <= MUL_MAX_W; i++) begin
      if (i < position && digits[i]) n++;
    end
    return n;
  endfunction

  // rounding columns kept below the field width. the dropped columns of every row sum to
  // less than rows * 2^(width-k), which must stay below 2^width for the ceiling to be exact.
  function automatic int unsigned mul_round_k(input logic [MUL_MAX_W-1:0] p);
    int unsigned rows;
    int unsigned k;
    rows = csd_count(csd_pos(p)) + csd_count(csd_neg(p)) + 2;
    k = MUL_ROUND_MIN_K;
    for (int i = 0; i < 16; i++) begin
      if ((1 << k) < rows) k++;
    end
    return k;
  endfunction

  // karatsuba leaf digits: 0 low half, 1 high half, 2 half sum
  function automatic int unsigned mul_leaf_digit(input int unsigned leaf, input int unsigned level);
    int unsigned d;
    d = leaf;
    for (int i = 0; i < 2; i++) begin
      if (i < 2 - level) d = d / 3;
    end
    return d % 3;
  endfunction

  // digit j of an operand enters a leaf when every level takes the half sum or the half that
  // holds it, bit 2 - level of j
  function automatic bit mul_leaf_selects(input int unsigned leaf, input int unsigned digit);
    int unsigned choice;
    bit take;
    take = 1'b1;
    for (int level = 0; level < 3; level++) begin
      choice = mul_leaf_digit(leaf, level);
      if (choice != 2 && choice != ((digit >> (2 - level)) & 1)) take = 1'b0;
    end
    return take;
  endfunction

  function automatic bit mul_term_valid(input int unsigned leaf, input int unsigned term);
    bit ok;
    ok = 1'b1;
    for (int level = 0; level < 3; level++) begin
      if (mul_leaf_digit(leaf, level) == 2 && term[2-level]) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit mul_term_negative(input int unsigned leaf, input int unsigned term);
    bit negative;
    negative = 1'b0;
    for (int level = 0; level < 3; level++) begin
      if (mul_leaf_digit(leaf, level) != 2 && term[2-level]) negative = !negative;
    end
    return negative;
  endfunction

  // weight 1 - 2^h for a low half, 2^2h - 2^h for a high half and 2^h for a half sum
  function automatic int unsigned mul_term_offset(input int unsigned width, input int unsigned leaf,
                                                  input int unsigned term);
    int unsigned offset;
    int unsigned half;
    offset = 0;
    for (int level = 0; level < 3; level++) begin
      half = width >> (level + 1);
      if (mul_leaf_digit(leaf, level) == 2 || term[2-level]) offset += half;
      else if (mul_leaf_digit(leaf, level) == 1) offset += 2 * half;
    end
    return offset;
  endfunction

  function automatic int unsigned mul_term_row(input int unsigned leaf, input int unsigned term);
    int unsigned row;
    row = 0;
    for (int i = 0; i < MUL_LEAVES * MUL_TERMS; i++) begin
      if (i < leaf * MUL_TERMS + term && mul_term_valid(i / MUL_TERMS, i % MUL_TERMS)) row++;
    end
    return row;
  endfunction

  // complemented leaf rows leave 2^offset - 2^(offset + 2 * leaf width) each
  function automatic logic [MUL_DOUBLE_W-1:0] mul_product_const(input int unsigned width);
    logic [MUL_DOUBLE_W-1:0] k;
    logic [MUL_DOUBLE_W-1:0] one;
    int unsigned offset;
    k   = '0;
    one = 1;
    for (int leaf = 0; leaf < MUL_LEAVES; leaf++) begin
      for (int term = 0; term < MUL_TERMS; term++) begin
        if (mul_term_valid(leaf, term) && mul_term_negative(leaf, term)) begin
          offset = mul_term_offset(width, leaf, term);
          k = k + (one << offset) - (one << (offset + 2 * mul_leaf_w(width)));
        end
      end
    end
    return k & ~({MUL_DOUBLE_W{1'b1}} << (2 * width));
  endfunction

  function automatic logic [MUL_MAX_W-1:0] mul_low_const(input logic [MUL_MAX_W-1:0] q,
                                                         input int unsigned width);
    logic [  MUL_MAX_W:0] negative;
    logic [MUL_MAX_W-1:0] k;
    logic [MUL_MAX_W-1:0] one;
    negative = csd_neg(q);
    k = '0;
    one = 1;
    for (int i = 0; i < MUL_MAX_W; i++) begin
      if (i < width && negative[i]) k = k + (one << i);
    end
    return k & mul_mask(width);
  endfunction

  // sign extension of the negative rows, shifted down past the dropped columns, plus the
  // rounding constant 2^k - 1
  function automatic logic [MUL_DOUBLE_W-1:0] mul_reduce_const(input logic [MUL_MAX_W-1:0] p,
                                                               input int unsigned width);
    logic [MUL_MAX_W:0] negative;
    logic [MUL_DOUBLE_W-1:0] k;
    logic [MUL_DOUBLE_W-1:0] one;
    int unsigned round;
    negative = csd_neg(p);
    round = mul_round_k(p);
    k = '0;
    one = 1;
    for (int i = 0; i <= MUL_MAX_W; i++) begin
      if (negative[i]) k = k + (one << i) - (one << (i + width));
    end
    k = k & ~({MUL_DOUBLE_W{1'b1}} << (2 * width));
    k = (k >> (width - round)) + (one << round) - one;
    return k & ~({MUL_DOUBLE_W{1'b1}} << (width + round));
  endfunction

  // -p * 2^k in width + k + 1 bits
  function automatic logic [MUL_DOUBLE_W-1:0] mul_minus_p(input logic [MUL_MAX_W-1:0] p,
                                                          input int unsigned width);
    logic [MUL_DOUBLE_W-1:0] k;
    int unsigned round;
    round = mul_round_k(p);
    k = ~({{MUL_MAX_W{1'b0}}, p} << round) + 1;
    return k & ~({MUL_DOUBLE_W{1'b1}} << (width + round + 1));
  endfunction

  function automatic int unsigned mul_product_latency(input int unsigned width);
    int unsigned split;
    int unsigned leaf;
    int unsigned merge;
    split = mul_tree_stages(MUL_DIGITS) + mul_add_stages(mul_leaf_w(width), MUL_LEAF_ADD_W);
    leaf = mul_tree_stages(mul_leaf_w(width)) +
        mul_add_stages(2 * mul_leaf_w(width), MUL_LEAF_ADD_W);
    merge = mul_tree_stages(MUL_PRODUCT_ROWS + 1) + mul_add_stages(width);
    return split + leaf + merge;
  endfunction

  function automatic int unsigned mul_low_latency(input int unsigned width,
                                                  input logic [MUL_MAX_W-1:0] p);
    logic [MUL_MAX_W-1:0] q;
    int unsigned rows;
    q = mont_q(p, width);
    rows = mul_digits_below(csd_pos(q), width) + mul_digits_below(csd_neg(q), width) + 1;
    return mul_tree_stages(rows) + mul_add_stages(width);
  endfunction

  function automatic int unsigned mul_reduce_latency(input int unsigned width,
                                                     input logic [MUL_MAX_W-1:0] p);
    int unsigned rows;
    rows = csd_count(csd_pos(p)) + csd_count(csd_neg(p)) + 2;
    return mul_tree_stages(rows) + mul_add_stages(width + mul_round_k(p) + 1) + 1;
  endfunction

endpackage
