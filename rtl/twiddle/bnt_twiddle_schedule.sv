module bnt_twiddle_schedule
  import bnt_pkg::*;
  import bnt_twiddle_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P,
    parameter int unsigned TAG_W = LOG_ONCHIP + $bits(stream_tag_t) + 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tw_req_t i_req,
    input  logic    i_req_valid,
    output logic    o_req_ready,
    output tw_req_t o_req,

    output logic                o_done_valid,
    output logic [JOB_ID_W-1:0] o_done_slot,
    output logic                o_done_bad_root,
    input  logic                i_cancel,

    output tw_state_e o_state,
    output logic      o_load_root,
    output logic      o_load_step,
    output logic      o_round_start,

    output logic                      o_issue,
    output opa_sel_e                  o_issue_opa,
    output opb_sel_e                  o_issue_opb,
    output logic     [LOG_ONCHIP-1:0] o_issue_src,
    output logic     [     TAG_W-1:0] o_issue_tag,

    output logic                         o_stream_start,
    input  logic                         i_stream_busy,
    input  logic                         i_stream_issue,
    input  logic                         i_stream_issue_table,
    input  logic        [LOG_ONCHIP-1:0] i_stream_issue_src,
    input  logic                         i_stream_issue_write,
    input  logic        [LOG_ONCHIP-1:0] i_stream_issue_entry,
    input  stream_tag_t                  i_stream_issue_tag,

    input logic               i_product_valid,
    input logic               i_product_check,
    input logic [FIELD_W-1:0] i_product
);

  localparam int unsigned ENTRY_W = LOG_ONCHIP;
  localparam int unsigned ROUND_W = $clog2(LOG_ONCHIP + 1);
  localparam int unsigned GAP_W = $clog2(TW_DEP_GAP + 1);
  localparam int unsigned HALF_W = FIELD_W / 2;
  localparam logic [FIELD_W-1:0] MONT_MINUS_ONE = FIELD_W'(mont_minus_one(MODULUS, FIELD_W));
  localparam logic [FIELD_W-1:0] P = FIELD_W'(MODULUS);
  localparam logic [ENTRY_W-1:0] STAGE_FACTOR_BASE = ENTRY_W'(1) << (LOG_ONCHIP - 1);

  // The tag leaves this module as a plain vector, so any change to this layout must be made
  // to the product tag of bnt_twiddle as well.
  typedef struct packed {
    logic                  write;
    logic                  capture;
    logic                  check;
    logic                  buf_sel;
    logic [LOG_ONCHIP-1:0] entry;
    stream_tag_t           stream;
  } product_tag_t;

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
  logic stream_start;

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
        issue = i_stream_issue;
        if (i_stream_issue_table) issue_opa = OPA_TABLE;
        else issue_opa = OPA_ONE;
        issue_opb = OPB_ONE;
        issue_src = i_stream_issue_src;
        issue_tag = '{
            write: i_stream_issue_write,
            capture: 1'b0,
            check: 1'b0,
            buf_sel: req_r.factor_buf,
            entry: i_stream_issue_entry,
            stream: i_stream_issue_tag
        };
        if (!i_stream_busy) state_nxt = TW_IDLE;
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
    end else begin
      state_r <= state_nxt;
      bad_r   <= bad_nxt;
      if (i_product_valid && i_product_check) bad_r <= i_product != MONT_MINUS_ONE;
      if (issue) since_issue_r <= '0;
      else if (!issue_ready) since_issue_r <= since_issue_r + 1'b1;
      if (round_start) since_round_r <= '0;
      else if (!round_ready) since_round_r <= since_round_r + 1'b1;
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

  assign o_req_ready = state_r == TW_IDLE;
  assign o_done_valid = state_r == TW_DONE;
  assign o_done_slot = req_r.slot;
  assign o_done_bad_root = bad_r;
  assign o_req = req_r;
  assign o_state = state_r;
  assign o_load_root = load_root;
  assign o_load_step = load_step;
  assign o_round_start = round_start;
  assign o_issue = issue;
  assign o_issue_opa = issue_opa;
  assign o_issue_opb = issue_opb;
  assign o_issue_src = issue_src;
  assign o_issue_tag = issue_tag;
  assign o_stream_start = stream_start;

`ifndef SYNTHESIS
  // open request
  logic outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
    end else begin
      if (accept) outstanding_r <= 1'b1;
      else if (o_done_valid || (i_cancel && state_r != TW_IDLE)) outstanding_r <= 1'b0;
    end
  end

  // tag width
  if (TAG_W != $bits(product_tag_t)) begin : g_tag_width
    $error("issue tag of %0d bits, expected %0d", TAG_W, $bits(product_tag_t));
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

  a_stream_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TW_STREAM |-> !bad_r && req_r.stream_en)
  else $error("stream open after a bad root");

  a_factor_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_req.factor_en && !i_req.factor_in_stage |-> i_req.factor_buf != i_req.stage_buf)
  else $error("factor table and stage tables in one buffer");
`endif

endmodule
