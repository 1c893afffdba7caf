module bnt_twiddle
  import bnt_pkg::*;
  import bnt_twiddle_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tw_req_t i_req,
    input  logic    i_req_valid,
    output logic    o_req_ready,

    output logic                o_done_valid,
    output logic [JOB_ID_W-1:0] o_done_slot,
    output logic                o_done_bad_root,

    output logic o_factor_ready,
    input  logic i_factor_used,
    input  logic i_cancel,

    input  logic [LANES-1:0]                 i_rd_valid,
    input  logic                             i_rd_buf,
    input  logic [LANES-1:0][LOG_ONCHIP-1:0] i_rd_addr,
    output logic [LANES-1:0][   FIELD_W-1:0] o_rd_data,

    input logic                       i_dwr_valid,
    input logic                       i_dwr_buf,
    input logic [1:0][LOG_ONCHIP-1:0] i_dwr_addr,
    input logic [1:0][   FIELD_W-1:0] i_dwr_data
);

  localparam int unsigned ENTRY_W = LOG_ONCHIP;
  localparam int unsigned ROUND_W = $clog2(LOG_ONCHIP + 1);
  localparam int unsigned GAP_W = $clog2(TW_DEP_GAP + 1);
  localparam int unsigned HALF_W = FIELD_W / 2;
  localparam logic [FIELD_W-1:0] MONT_ONE = FIELD_W'(r_mod_p(MODULUS, FIELD_W));
  localparam logic [FIELD_W-1:0] MONT_MINUS_ONE = FIELD_W'(mont_minus_one(MODULUS, FIELD_W));
  localparam logic [FIELD_W-1:0] P = FIELD_W'(MODULUS);
  localparam logic [ENTRY_W-1:0] STAGE_FACTOR_BASE = ENTRY_W'(1) << (LOG_ONCHIP - 1);

  typedef struct packed {
    logic                  write;
    logic                  capture;
    logic                  check;
    logic                  buf_sel;
    logic [LOG_ONCHIP-1:0] entry;
    stream_tag_t           stream;
  } product_tag_t;

  localparam int unsigned TAG_W = $bits(product_tag_t);

  function automatic logic [ENTRY_W-1:0] reverse(input logic [ENTRY_W-1:0] index,
                                                 input logic [ROUND_W-1:0] bits);
    logic [ENTRY_W-1:0] r;
    for (int unsigned i = 0; i < ENTRY_W; i++) r[i] = index[ENTRY_W-1-i];
    return r >> (ROUND_W'(ENTRY_W) - bits);
  endfunction

  // request
  tw_req_t req_r;
  tw_state_e state_r;
  tw_state_e state_nxt;
  logic accept;

  // root range check, split at half width
  logic above_r;
  logic hi_gt_r;
  logic hi_eq_r;
  logic lo_ge_r;
  logic is_minus_one_r;
  logic range_bad;

  // schedule
  logic [ROUND_W-1:0] top_r;
  logic [ROUND_W-1:0] top_nxt;
  logic [LOG_N_W-1:0] squares_r;
  logic [LOG_N_W-1:0] squares_nxt;
  logic factor_phase_r;
  logic factor_phase_nxt;
  logic [ROUND_W-1:0] rounds_r;
  logic [ROUND_W-1:0] rounds_nxt;
  logic [ROUND_W-1:0] round_r;
  logic [ROUND_W-1:0] round_nxt;
  logic [ENTRY_W-1:0] round_bit_r;
  logic [ENTRY_W-1:0] round_bit_nxt;
  logic [ENTRY_W-1:0] k_r;
  logic [ENTRY_W-1:0] k_nxt;
  logic init_pending_r;
  logic init_pending_nxt;
  logic round_open_r;
  logic round_open_nxt;
  logic [ENTRY_W-1:0] copy_dst_r;
  logic [ENTRY_W-1:0] copy_dst_nxt;
  logic [ENTRY_W-1:0] copy_src_r;
  logic [ENTRY_W-1:0] copy_src_nxt;
  logic [ENTRY_W-1:0] copy_stride_r;
  logic [ENTRY_W-1:0] copy_stride_nxt;
  logic [GAP_W-1:0] since_issue_r;
  logic [GAP_W-1:0] since_round_r;
  logic issue_ready;
  logic round_ready;
  logic round_start;
  logic load_root;
  logic load_step;
  logic bad_r;
  logic bad_nxt;
  logic [ENTRY_W-1:0] top_bit;
  logic [ENTRY_W-1:0] factor_base;
  opa_sel_e factor_opa;

  // issue
  logic issue;
  opa_sel_e issue_opa;
  opb_sel_e issue_opb;
  logic [ENTRY_W-1:0] issue_src;
  product_tag_t issue_tag;
  logic [ENTRY_W-1:0] ladder_src;
  logic [ENTRY_W-1:0] ladder_dst;

  // operand pipeline
  logic issue_valid_r;
  opa_sel_e issue_opa_r;
  opb_sel_e issue_opb_r;
  logic issue_round_start_r;
  logic [ENTRY_W-1:0] issue_src_r;
  product_tag_t issue_tag_r;
  logic p1_valid_r;
  opa_sel_e p1_opa_r;
  opb_sel_e p1_opb_r;
  logic p1_round_start_r;
  product_tag_t p1_tag_r;
  logic p2_valid_r;
  opa_sel_e p2_opa_r;
  opb_sel_e p2_opb_r;
  product_tag_t p2_tag_r;
  logic [FIELD_W-1:0] table_data;
  logic [FIELD_W-1:0] operand_a;
  logic [FIELD_W-1:0] operand_b;
  logic mul_valid_r;
  logic [FIELD_W-1:0] mul_a_r;
  logic [FIELD_W-1:0] mul_b_r;
  product_tag_t mul_tag_r;
  logic product_valid;
  logic [FIELD_W-1:0] product;
  product_tag_t product_tag;

  // round power and next square
  logic [FIELD_W-1:0] power_r;
  logic [FIELD_W-1:0] next_power_r;

  // factor stream
  logic stream_start;
  logic stream_busy;
  logic stream_ready;
  logic stream_issue;
  logic stream_issue_table;
  logic [ENTRY_W-1:0] stream_issue_src;
  logic stream_issue_write;
  logic [ENTRY_W-1:0] stream_issue_entry;
  stream_tag_t stream_issue_tag;
  logic [FIELD_W-1:0] stream_operand_a;
  logic [FIELD_W-1:0] stream_operand_b;
  logic issue_stream_r;
  logic p1_stream_r;
  logic p2_stream_r;

  assign accept = i_req_valid && o_req_ready;
  assign issue_ready = since_issue_r == GAP_W'(TW_DEP_GAP);
  assign round_ready = since_round_r == GAP_W'(TW_DEP_GAP);
  assign top_bit = ENTRY_W'(1'b1) << top_r;
  assign factor_base = req_r.factor_in_stage ? STAGE_FACTOR_BASE : '0;
  // A streamed request applies its start in the stream, and its factor table starts from one.
  assign factor_opa = req_r.stream_en ? OPA_ONE : OPA_START;
  assign range_bad = above_r || hi_gt_r || (hi_eq_r && lo_ge_r);
  assign stream_start = state_r == TW_DONE && req_r.stream_en && !bad_r && !i_cancel;

  // table entry of a ladder index
  always_comb begin
    if (factor_phase_r) begin
      ladder_src = factor_base | (req_r.factor_bitrev ? reverse(k_r, rounds_r) : k_r);
      ladder_dst = factor_base |
          (req_r.factor_bitrev ? reverse(round_bit_r | k_r, rounds_r) : round_bit_r | k_r);
    end else begin
      ladder_src = top_bit | k_r;
      ladder_dst = top_bit | round_bit_r | k_r;
    end
  end

  // schedule
  always_comb begin
    state_nxt = state_r;
    top_nxt = top_r;
    squares_nxt = squares_r;
    factor_phase_nxt = factor_phase_r;
    rounds_nxt = rounds_r;
    round_nxt = round_r;
    round_bit_nxt = round_bit_r;
    k_nxt = k_r;
    init_pending_nxt = init_pending_r;
    round_open_nxt = round_open_r;
    copy_dst_nxt = copy_dst_r;
    copy_src_nxt = copy_src_r;
    copy_stride_nxt = copy_stride_r;
    bad_nxt = bad_r;
    load_root = 1'b0;
    load_step = 1'b0;
    round_start = 1'b0;
    issue = 1'b0;
    issue_opa = OPA_TABLE;
    issue_opb = OPB_POWER;
    issue_src = ladder_src;
    issue_tag = '{
        write: 1'b1,
        capture: 1'b0,
        check: 1'b0,
        buf_sel: req_r.stage_buf,
        entry: ladder_dst,
        stream: '0
    };
    if (factor_phase_r && !req_r.factor_in_stage) issue_tag.buf_sel = req_r.factor_buf;

    case (state_r)
      TW_IDLE: begin
        if (accept) begin
          bad_nxt   = 1'b0;
          state_nxt = TW_COMPARE;
        end
      end

      TW_COMPARE: begin
        load_root = 1'b1;
        top_nxt = ROUND_W'(req_r.log_n - 1'b1);
        squares_nxt = req_r.pre_squares;
        state_nxt = TW_DECIDE;
      end

      // A root out of range or an unusable root of a two-point transform ends here, before
      // any product. With squares first, the last square of a two-point transform is checked.
      TW_DECIDE: begin
        factor_phase_nxt = 1'b0;
        rounds_nxt = top_r;
        round_nxt = '0;
        round_bit_nxt = ENTRY_W'(1'b1);
        k_nxt = '0;
        init_pending_nxt = 1'b1;
        round_open_nxt = 1'b0;
        if (range_bad || (req_r.log_n <= LOG_N_W'(1'b1) && squares_r == '0 && !is_minus_one_r))
        begin
          bad_nxt   = 1'b1;
          state_nxt = TW_DONE;
        end else if (squares_r != '0) begin
          state_nxt = TW_SQUARE;
        end else begin
          state_nxt = TW_LADDER;
        end
      end

      // square a root of a larger transform down to the top stage
      TW_SQUARE: begin
        if (round_ready) begin
          issue = 1'b1;
          round_start = 1'b1;
          issue_opa = OPA_POWER;
          issue_opb = OPB_POWER;
          issue_tag.write = 1'b0;
          issue_tag.capture = 1'b1;
          issue_tag.check = !factor_phase_r && req_r.log_n == LOG_N_W'(1'b1) &&
              squares_r == LOG_N_W'(1'b1);
          squares_nxt = squares_r - 1'b1;
          if (squares_r == LOG_N_W'(1'b1)) state_nxt = TW_LADDER;
        end
      end

      // Round m multiplies entries 0 .. 2^m-1 by the power p^(2^m), giving entries
      // 2^m .. 2^(m+1)-1, and squares the power first for the next round.
      TW_LADDER: begin
        if (init_pending_r) begin
          issue = 1'b1;
          issue_opa = factor_phase_r ? factor_opa : OPA_ONE;
          issue_opb = OPB_ONE;
          issue_tag.entry = factor_phase_r ? factor_base : top_bit;
          init_pending_nxt = 1'b0;
        end else if (round_r == rounds_r) begin
          state_nxt = factor_phase_r ? TW_DRAIN : TW_STAGE_DRAIN;
        end else if (!round_open_r) begin
          if (round_ready) begin
            issue = 1'b1;
            round_start = 1'b1;
            round_open_nxt = 1'b1;
            if (!factor_phase_r || round_r != rounds_r - 1'b1) begin
              issue_opa = OPA_POWER;
              issue_tag.write = 1'b0;
              issue_tag.capture = 1'b1;
              issue_tag.check = !factor_phase_r && round_r == rounds_r - 1'b1;
            end else begin
              // the last factor round needs no further power
              issue_opa = factor_opa;
              k_nxt = k_r + 1'b1;
              if (k_r + 1'b1 == round_bit_r) begin
                k_nxt = '0;
                round_nxt = round_r + 1'b1;
                round_bit_nxt = round_bit_r << 1;
                round_open_nxt = 1'b0;
              end
            end
          end
        end else begin
          issue = 1'b1;
          if (k_r == '0) issue_opa = factor_phase_r ? factor_opa : OPA_ONE;
          k_nxt = k_r + 1'b1;
          if (k_r + 1'b1 == round_bit_r) begin
            k_nxt = '0;
            round_nxt = round_r + 1'b1;
            round_bit_nxt = round_bit_r << 1;
            round_open_nxt = 1'b0;
          end
        end
      end

      // The smaller stage tables take every 2^(top-s)-th entry of the top one, through the
      // multiplier by one so that every write comes from one port.
      TW_STAGE_DRAIN: begin
        copy_dst_nxt = ENTRY_W'(1'b1);
        copy_src_nxt = top_bit;
        copy_stride_nxt = top_bit;
        // The check square opens the last round, so its result is in bad_r once the drain
        // has waited out the round's later products.
        if (issue_ready) begin
          if (bad_r) state_nxt = TW_DONE;
          else if (top_r != '0) state_nxt = TW_COPY;
          else if (req_r.factor_en) begin
            load_step = 1'b1;
            state_nxt = TW_LADDER;
          end else state_nxt = TW_DONE;
        end
      end

      TW_COPY: begin
        issue = 1'b1;
        issue_opb = OPB_ONE;
        issue_src = copy_src_r;
        issue_tag.entry = copy_dst_r;
        copy_dst_nxt = copy_dst_r + 1'b1;
        if ((copy_dst_r & (copy_dst_r + 1'b1)) == '0) begin
          copy_src_nxt = top_bit;
          copy_stride_nxt = copy_stride_r >> 1;
        end else begin
          copy_src_nxt = copy_src_r + copy_stride_r;
        end
        if (copy_dst_r + 1'b1 == top_bit) begin
          if (req_r.factor_en) begin
            load_step = 1'b1;
            state_nxt = TW_LADDER;
          end else state_nxt = TW_DRAIN;
        end
      end

      TW_DRAIN: begin
        if (issue_ready) state_nxt = TW_DONE;
      end

      TW_DONE: begin
        if (stream_start) state_nxt = TW_STREAM;
        else state_nxt = TW_IDLE;
      end

      TW_STREAM: begin
        issue = stream_issue;
        if (stream_issue_table) issue_opa = OPA_TABLE;
        else issue_opa = OPA_ONE;
        issue_opb = OPB_ONE;
        issue_src = stream_issue_src;
        issue_tag = '{
            write: stream_issue_write,
            capture: 1'b0,
            check: 1'b0,
            buf_sel: req_r.factor_buf,
            entry: stream_issue_entry,
            stream: stream_issue_tag
        };
        if (!stream_busy) state_nxt = TW_IDLE;
      end

      TW_CANCEL: begin
        if (issue_ready) state_nxt = TW_IDLE;
      end

      default: begin
        state_nxt = TW_IDLE;
      end
    endcase

    // Products already issued still land after a cancel, so the unit waits for them before
    // it takes the next request.
    if (i_cancel && state_r != TW_IDLE) begin
      state_nxt = state_r == TW_DONE ? TW_IDLE : TW_CANCEL;
    end

    // factor ladder set-up, the step squared first when asked
    if (load_step) begin
      factor_phase_nxt = 1'b1;
      squares_nxt = req_r.factor_squares;
      if (state_nxt == TW_LADDER && req_r.factor_squares != '0) state_nxt = TW_SQUARE;
      rounds_nxt = ROUND_W'(req_r.log_n);
      round_nxt = '0;
      round_bit_nxt = ENTRY_W'(1'b1);
      k_nxt = '0;
      init_pending_nxt = 1'b1;
      round_open_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TW_IDLE;
      bad_r <= 1'b0;
      since_issue_r <= GAP_W'(TW_DEP_GAP);
      since_round_r <= GAP_W'(TW_DEP_GAP);
      issue_valid_r <= 1'b0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      bad_r   <= bad_nxt;
      if (product_valid && product_tag.check) bad_r <= product != MONT_MINUS_ONE;
      if (issue) since_issue_r <= '0;
      else if (!issue_ready) since_issue_r <= since_issue_r + 1'b1;
      if (round_start) since_round_r <= '0;
      else if (!round_ready) since_round_r <= since_round_r + 1'b1;
      issue_valid_r <= issue;
      p1_valid_r <= issue_valid_r;
      p2_valid_r <= p1_valid_r;
      mul_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      top_r <= '0;
      squares_r <= '0;
      factor_phase_r <= 1'b0;
      rounds_r <= '0;
      round_r <= '0;
      round_bit_r <= '0;
      k_r <= '0;
      init_pending_r <= 1'b0;
      round_open_r <= 1'b0;
      copy_dst_r <= '0;
      copy_src_r <= '0;
      copy_stride_r <= '0;
    end else begin
      top_r <= top_nxt;
      squares_r <= squares_nxt;
      factor_phase_r <= factor_phase_nxt;
      rounds_r <= rounds_nxt;
      round_r <= round_nxt;
      round_bit_r <= round_bit_nxt;
      k_r <= k_nxt;
      init_pending_r <= init_pending_nxt;
      round_open_r <= round_open_nxt;
      copy_dst_r <= copy_dst_nxt;
      copy_src_r <= copy_src_nxt;
      copy_stride_r <= copy_stride_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) req_r <= i_req;
  end

  always_ff @(posedge i_clk) begin
    above_r <= |(req_r.root & ~field_mask(FIELD_W));
    hi_gt_r <= req_r.root[FIELD_W-1:HALF_W] > P[FIELD_W-1:HALF_W];
    hi_eq_r <= req_r.root[FIELD_W-1:HALF_W] == P[FIELD_W-1:HALF_W];
    lo_ge_r <= req_r.root[HALF_W-1:0] >= P[HALF_W-1:0];
    is_minus_one_r <= req_r.root[FIELD_W-1:0] == MONT_MINUS_ONE;
  end

  // powers
  always_ff @(posedge i_clk) begin
    if (load_root) next_power_r <= req_r.root[FIELD_W-1:0];
    else if (load_step) next_power_r <= req_r.factor_step[FIELD_W-1:0];
    else if (product_valid && product_tag.capture) next_power_r <= product;
    if (p1_valid_r && p1_round_start_r) power_r <= next_power_r;
  end

  // issue, table read, operands
  always_ff @(posedge i_clk) begin
    issue_opa_r <= issue_opa;
    issue_opb_r <= issue_opb;
    issue_round_start_r <= round_start;
    issue_src_r <= issue_src;
    issue_tag_r <= issue_tag;
    issue_stream_r <= state_r == TW_STREAM;
    p1_stream_r <= issue_stream_r;
    p2_stream_r <= p1_stream_r;
    p1_opa_r <= issue_opa_r;
    p1_opb_r <= issue_opb_r;
    p1_round_start_r <= issue_round_start_r;
    p1_tag_r <= issue_tag_r;
    p2_opa_r <= p1_opa_r;
    p2_opb_r <= p1_opb_r;
    p2_tag_r <= p1_tag_r;
  end

  always_comb begin
    case (p2_opa_r)
      OPA_TABLE: operand_a = table_data;
      OPA_ONE:   operand_a = MONT_ONE;
      OPA_START: operand_a = req_r.factor_start[FIELD_W-1:0];
      OPA_POWER: operand_a = power_r;
      default:   operand_a = power_r;
    endcase
    operand_b = (p2_opb_r == OPB_ONE) ? MONT_ONE : power_r;
  end

  always_ff @(posedge i_clk) begin
    mul_a_r   <= p2_stream_r ? stream_operand_a : operand_a;
    mul_b_r   <= p2_stream_r ? stream_operand_b : operand_b;
    mul_tag_r <= p2_tag_r;
  end

  bnt_twiddle_stream #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (stream_start),
      .i_root         (req_r.root[FIELD_W-1:0]),
      .i_factor_start (req_r.factor_start[FIELD_W-1:0]),
      .i_coset        (req_r.stream_coset),
      .i_coset_step   (req_r.factor_step[FIELD_W-1:0]),
      .i_squares      (req_r.stream_squares),
      .i_log_wrap     (req_r.stream_log_wrap),
      .i_log_batches  (req_r.stream_log_batches),
      .i_cancel       (i_cancel),
      .i_factor_used  (i_factor_used),
      .o_factor_ready (stream_ready),
      .o_busy         (stream_busy),
      .o_issue        (stream_issue),
      .o_issue_table  (stream_issue_table),
      .o_issue_src    (stream_issue_src),
      .o_issue_write  (stream_issue_write),
      .o_issue_entry  (stream_issue_entry),
      .o_issue_tag    (stream_issue_tag),
      .i_table_data   (table_data),
      .o_operand_a    (stream_operand_a),
      .o_operand_b    (stream_operand_b),
      .i_product_valid(product_valid),
      .i_product      (product),
      .i_product_tag  (product_tag.stream)
  );

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (TAG_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid_r),
      .i_a    (mul_a_r),
      .i_b    (mul_b_r),
      .i_tag  (mul_tag_r),
      .o_valid(product_valid),
      .o_c    (product),
      .o_tag  (product_tag)
  );

  bnt_twiddle_ram #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (i_rd_valid),
      .i_rd_buf   (i_rd_buf),
      .i_rd_addr  (i_rd_addr),
      .o_rd_data  (o_rd_data),
      .i_dwr_valid(i_dwr_valid),
      .i_dwr_buf  (i_dwr_buf),
      .i_dwr_addr (i_dwr_addr),
      .i_dwr_data (i_dwr_data),
      .i_brd_valid(issue_valid_r && issue_opa_r == OPA_TABLE),
      .i_brd_buf  (issue_tag_r.buf_sel),
      .i_brd_addr (issue_src_r),
      .o_brd_data (table_data),
      .i_bwr_valid(product_valid && product_tag.write),
      .i_bwr_buf  (product_tag.buf_sel),
      .i_bwr_addr (product_tag.entry),
      .i_bwr_data (product)
  );

  assign o_req_ready = state_r == TW_IDLE;
  assign o_done_valid = state_r == TW_DONE;
  assign o_done_slot = req_r.slot;
  assign o_done_bad_root = bad_r;
  assign o_factor_ready = stream_ready;

`ifndef SYNTHESIS
  // open request and entries awaiting their product
  logic outstanding_r;
  logic [1:0][(1<<LOG_ONCHIP)-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
      pending_r <= '0;
    end else begin
      if (accept) outstanding_r <= 1'b1;
      else if (o_done_valid || (i_cancel && state_r != TW_IDLE)) outstanding_r <= 1'b0;
      if (issue && issue_tag.write) pending_r[issue_tag.buf_sel][issue_tag.entry] <= 1'b1;
      if (product_valid && product_tag.write) begin
        pending_r[product_tag.buf_sel][product_tag.entry] <= 1'b0;
      end
    end
  end

  a_accept_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TW_IDLE && !i_req_valid |=> state_r == TW_IDLE)
  else $error("build started without a request");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !outstanding_r)
  else $error("request accepted while a build is open");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> outstanding_r)
  else $error("done without an open request");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |=> !o_done_valid)
  else $error("done held for more than a cycle");

  a_log_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_req.log_n != '0 && i_req.log_n <= LOG_N_W'(LOG_ONCHIP))
  else $error("build request with log_n %0d", i_req.log_n);

  a_stream_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_req.stream_en |-> i_req.factor_buf != i_req.stage_buf &&
      (!i_req.factor_en || i_req.factor_in_stage))
  else $error("factor stream into the stage buffer or over a factor table");

  a_stage_factor_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_req.factor_en && i_req.factor_in_stage |->
      i_req.log_n < LOG_N_W'(LOG_ONCHIP))
  else $error("factor table of 2^%0d entries beside the stage tables", i_req.log_n);

  a_coset_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_req.stream_coset |-> i_req.stream_en)
  else $error("coset factors without a stream");

  a_factor_ready_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_ready |-> state_r == TW_STREAM)
  else $error("factor table offered outside a stream");

  a_factor_table_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_factor_ready |-> pending_r[req_r.factor_buf] == '0)
  else $error("factor table offered with entries still to be written");

  a_stream_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TW_STREAM |-> !bad_r && req_r.stream_en)
  else $error("stream open after a bad root");

  a_factor_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_req.factor_en && !i_req.factor_in_stage |-> i_req.factor_buf != i_req.stage_buf)
  else $error("factor table and stage tables in one buffer");

  a_drained_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TW_IDLE |-> !mul_valid_r && !product_valid)
  else $error("product in flight while idle");

  a_power_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_root || load_step) |-> !(product_valid && product_tag.capture))
  else $error("power loaded while a square returns");

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r && issue_opa_r == OPA_TABLE |-> !pending_r[issue_tag_r.buf_sel][issue_src_r])
  else $error("entry %0d read before its product is written", issue_src_r);
`endif

endmodule
