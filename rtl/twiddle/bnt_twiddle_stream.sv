module bnt_twiddle_stream
  import bnt_pkg::*;
  import bnt_twiddle_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    // request fields, held while the stream is open
    input  logic               i_start,
    input  logic [FIELD_W-1:0] i_root,
    input  logic [FIELD_W-1:0] i_factor_start,
    input  logic               i_coset,
    input  logic [FIELD_W-1:0] i_coset_step,
    input  logic [LOG_N_W-1:0] i_squares,
    input  logic [LOG_N_W-1:0] i_log_wrap,
    input  logic [LOG_N_W-1:0] i_log_batches,
    input  logic               i_cancel,
    input  logic               i_factor_used,
    output logic               o_factor_ready,
    output logic               o_busy,

    // products
    output logic                         o_issue,
    output logic                         o_issue_table,
    output logic        [LOG_ONCHIP-1:0] o_issue_src,
    output logic                         o_issue_write,
    output logic        [LOG_ONCHIP-1:0] o_issue_entry,
    output stream_tag_t                  o_issue_tag,

    // operands in the cycle that the table read returns
    input  logic [FIELD_W-1:0] i_table_data,
    output logic [FIELD_W-1:0] o_operand_a,
    output logic [FIELD_W-1:0] o_operand_b,

    input logic                      i_product_valid,
    input logic        [FIELD_W-1:0] i_product,
    input stream_tag_t               i_product_tag
);

  localparam int unsigned COLUMN_W = LOG_ONCHIP - TILE_LOG_W;
  localparam int unsigned ROUND_W = $clog2(COLUMN_W + 1);
  localparam int unsigned GAP_W = $clog2(TW_DEP_GAP + 1);
  localparam int unsigned BATCH_W = MAX_LOG_N_LIMIT;
  localparam int unsigned TRANSFORMS = 1 << TILE_LOG_W;
  // coset set-up issues the eight column starts and three squares of the generator
  localparam int unsigned COSET_ISSUES = TRANSFORMS + TILE_LOG_W;
  localparam logic [FIELD_W-1:0] MONT_ONE = FIELD_W'(r_mod_p(MODULUS, FIELD_W));

  // A ladder read sits no earlier in its round than the write it depends on sat in the round
  // before, so rounds need only start a full dependency gap apart. The one-round ladder of a
  // single-bit column has no squares to pad it and waits for the update products instead.
  localparam bit LAST_ROUND_DRAINS = COLUMN_W == 1;

  function automatic logic [COLUMN_W-1:0] reverse(input logic [COLUMN_W-1:0] index);
    logic [COLUMN_W-1:0] r;
    for (int unsigned i = 0; i < COLUMN_W; i++) r[i] = index[COLUMN_W-1-i];
    return r;
  endfunction

  function automatic logic [BATCH_W-1:0] low_mask(input logic [LOG_N_W-1:0] bits);
    return BATCH_W'((64'd1 << bits) - 64'd1);
  endfunction

  stream_state_e state_r;
  stream_state_e state_nxt;
  logic [LOG_N_W-1:0] squares_r;
  logic [LOG_N_W-1:0] squares_nxt;
  logic [TILE_LOG_W:0] chain_r;
  logic [TILE_LOG_W:0] chain_nxt;
  logic [TILE_LOG_W-1:0] transform_r;
  logic [TILE_LOG_W-1:0] transform_nxt;
  logic entry_half_r;
  logic entry_half_nxt;
  logic [ROUND_W-1:0] round_r;
  logic [ROUND_W-1:0] round_nxt;
  logic [COLUMN_W-1:0] k_r;
  logic [COLUMN_W-1:0] k_nxt;
  logic square_pending_r;
  logic square_pending_nxt;
  logic round_open_r;
  logic round_open_nxt;
  logic [BATCH_W-1:0] batch_r;
  logic [BATCH_W-1:0] batch_nxt;
  logic [GAP_W-1:0] since_issue_r;
  logic [GAP_W-1:0] since_round_r;
  logic issue_ready;
  logic round_ready;
  logic round_start;

  logic [COLUMN_W-1:0] round_bit;
  logic last_round;
  logic last_k;
  logic last_batch;
  logic wrap;
  logic [2:0] power_slot;
  logic [2:0] next_slot;
  logic reload_root;

  stream_opa_e sel_a;
  stream_opb_e sel_b;
  logic power_read;
  logic [POWER_ADDR_W-1:0] power_raddr;

  // operand pipeline, aligned with the table read
  logic issue_valid_r;
  stream_opa_e issue_sel_a_r;
  stream_opb_e issue_sel_b_r;
  logic issue_power_read_r;
  logic [POWER_ADDR_W-1:0] issue_power_raddr_r;
  stream_tag_t issue_tag_r;
  stream_opa_e p1_sel_a_r;
  stream_opb_e p1_sel_b_r;
  stream_opa_e p2_sel_a_r;
  stream_opb_e p2_sel_b_r;
  logic [FIELD_W-1:0] power_rdata;
  logic [FIELD_W-1:0] power_data_r;
  logic [FIELD_W-1:0] step_r;
  logic [FIELD_W-1:0] start_r;

  assign issue_ready = since_issue_r == GAP_W'(TW_DEP_GAP);
  assign round_ready = since_round_r == GAP_W'(TW_DEP_GAP) &&
      (!(LAST_ROUND_DRAINS && last_round) || issue_ready);
  assign round_bit = COLUMN_W'(1'b1) << round_r;
  assign last_round = round_r == ROUND_W'(COLUMN_W - 1);
  assign last_k = k_r == round_bit - 1'b1;
  assign last_batch = batch_r == low_mask(i_log_batches);
  assign wrap = (batch_r & low_mask(i_log_wrap)) == '0;
  assign power_slot = round_r == '0 ? SLOT_OMEGA : round_r[0] ? SLOT_PING1 : SLOT_PING0;
  assign next_slot = round_r[0] ? SLOT_PING0 : SLOT_PING1;

  // schedule
  always_comb begin
    state_nxt = state_r;
    squares_nxt = squares_r;
    chain_nxt = chain_r;
    transform_nxt = transform_r;
    entry_half_nxt = entry_half_r;
    round_nxt = round_r;
    k_nxt = k_r;
    square_pending_nxt = square_pending_r;
    round_open_nxt = round_open_r;
    batch_nxt = batch_r;
    round_start = 1'b0;
    reload_root = 1'b0;
    o_issue = 1'b0;
    o_issue_table = 1'b0;
    o_issue_src = '0;
    o_issue_write = 1'b0;
    o_issue_entry = '0;
    o_issue_tag = '0;
    sel_a = SA_ONE;
    sel_b = SB_ONE;
    power_raddr = '0;

    case (state_r)
      STREAM_IDLE: begin
        if (i_start) begin
          squares_nxt = i_squares;
          chain_nxt   = '0;
          state_nxt   = i_coset ? STREAM_COSET : STREAM_SQUARE;
        end
      end

      // Column starts F g^t into the coset base slots while the step register holds g, then
      // g^8 into the start register, which the coset updates take in place of F.
      STREAM_COSET: begin
        if (issue_ready) begin
          if (chain_r == (TILE_LOG_W + 1)'(COSET_ISSUES)) begin
            reload_root = 1'b1;
            chain_nxt   = '0;
            state_nxt   = STREAM_SQUARE;
          end else begin
            o_issue   = 1'b1;
            chain_nxt = chain_r + 1'b1;
            if (chain_r < (TILE_LOG_W + 1)'(TRANSFORMS)) begin
              if (chain_r == '0) sel_a = SA_START;
              else begin
                sel_a = SA_POWER;
                sel_b = SB_STEP;
                power_raddr = {SLOT_COSET_BASE, TILE_LOG_W'(chain_r - 1'b1)};
              end
              o_issue_tag.power_write = 1'b1;
              o_issue_tag.power_addr  = {SLOT_COSET_BASE, chain_r[TILE_LOG_W-1:0]};
            end else begin
              sel_a = SA_STEP;
              sel_b = SB_STEP;
              if (chain_r == (TILE_LOG_W + 1)'(COSET_ISSUES - 1)) o_issue_tag.start_capture = 1'b1;
              else o_issue_tag.step_capture = 1'b1;
            end
          end
        end
      end

      // omega from the root, one dependent square at a time
      STREAM_SQUARE: begin
        if (squares_r == '0) begin
          chain_nxt = '0;
          state_nxt = STREAM_BASE;
        end else if (issue_ready) begin
          o_issue = 1'b1;
          sel_a = SA_STEP;
          sel_b = SB_STEP;
          o_issue_tag.step_capture = 1'b1;
          squares_nxt = squares_r - 1'b1;
        end
      end

      // Omega^t for every transform, then Omega^8 replaces omega in the step register
      STREAM_BASE: begin
        if (issue_ready) begin
          o_issue = 1'b1;
          if (chain_r != '0) begin
            sel_a = SA_POWER;
            sel_b = SB_STEP;
            power_raddr = {SLOT_BASE, TILE_LOG_W'(chain_r - 1'b1)};
          end
          if (chain_r == (TILE_LOG_W + 1)'(TRANSFORMS)) begin
            o_issue_tag.step_capture = 1'b1;
            transform_nxt = '0;
            entry_half_nxt = 1'b0;
            batch_nxt = '0;
            state_nxt = STREAM_UPDATE;
          end else begin
            o_issue_tag.power_write = 1'b1;
            o_issue_tag.power_addr  = {SLOT_BASE, chain_r[TILE_LOG_W-1:0]};
          end
          chain_nxt = chain_r + 1'b1;
        end
      end

      // per transform, its omega of this batch and the entry of column 0
      STREAM_UPDATE: begin
        o_issue = 1'b1;
        round_start = transform_r == '0 && !entry_half_r;
        if (!entry_half_r) begin
          sel_a = SA_POWER;
          sel_b = wrap ? SB_ONE : SB_STEP;
          power_raddr = {wrap ? SLOT_BASE : SLOT_OMEGA, transform_r};
          o_issue_tag.power_write = 1'b1;
          o_issue_tag.power_addr = {SLOT_OMEGA, transform_r};
          entry_half_nxt = 1'b1;
        end else begin
          sel_a = SA_START;
          if (i_coset) begin
            sel_a = wrap ? SA_POWER : SA_START;
            sel_b = wrap ? SB_ONE : SB_POWER;
            power_raddr = {wrap ? SLOT_COSET_BASE : SLOT_COSET, transform_r};
            o_issue_tag.power_write = 1'b1;
            o_issue_tag.power_addr = {SLOT_COSET, transform_r};
          end
          o_issue_write  = 1'b1;
          o_issue_entry  = {transform_r, COLUMN_W'(0)};
          entry_half_nxt = 1'b0;
          transform_nxt  = transform_r + 1'b1;
          if (transform_r == TILE_LOG_W'(TRANSFORMS - 1)) begin
            round_nxt = '0;
            k_nxt = '0;
            square_pending_nxt = COLUMN_W > 1;
            round_open_nxt = 1'b0;
            state_nxt = STREAM_ROUND;
          end
        end
      end

      // Round i multiplies columns 0 .. 2^i-1 of each transform by omega_t^(2^i), giving
      // columns 2^i .. 2^(i+1)-1, after squaring that power for the next round.
      STREAM_ROUND: begin
        if (round_open_r || round_ready) begin
          o_issue = 1'b1;
          round_start = !round_open_r;
          round_open_nxt = 1'b1;
          sel_a = SA_POWER;
          sel_b = SB_POWER;
          power_raddr = {power_slot, transform_r};
          if (square_pending_r) begin
            o_issue_tag.power_write = 1'b1;
            o_issue_tag.power_addr = {next_slot, transform_r};
            square_pending_nxt = 1'b0;
          end else begin
            sel_a = SA_TABLE;
            o_issue_table = 1'b1;
            o_issue_src = {transform_r, reverse(k_r)};
            o_issue_write = 1'b1;
            o_issue_entry = {transform_r, reverse(k_r | round_bit)};
            k_nxt = k_r + 1'b1;
            if (last_k) begin
              k_nxt = '0;
              transform_nxt = transform_r + 1'b1;
              square_pending_nxt = !last_round;
              if (transform_r == TILE_LOG_W'(TRANSFORMS - 1)) begin
                round_nxt = round_r + 1'b1;
                round_open_nxt = 1'b0;
                square_pending_nxt = 32'(round_r) + 2 < COLUMN_W;
                if (last_round) state_nxt = STREAM_DRAIN;
              end
            end
          end
        end
      end

      STREAM_DRAIN: begin
        if (issue_ready) state_nxt = STREAM_READY;
      end

      STREAM_READY: begin
        if (i_factor_used) begin
          if (last_batch) state_nxt = STREAM_IDLE;
          else begin
            batch_nxt = batch_r + 1'b1;
            transform_nxt = '0;
            entry_half_nxt = 1'b0;
            state_nxt = STREAM_UPDATE;
          end
        end
      end

      default: begin
        state_nxt = STREAM_IDLE;
      end
    endcase

    if (i_cancel) state_nxt = STREAM_IDLE;
  end

  assign power_read = sel_a == SA_POWER || sel_b == SB_POWER;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STREAM_IDLE;
      since_issue_r <= GAP_W'(TW_DEP_GAP);
      since_round_r <= GAP_W'(TW_DEP_GAP);
      issue_valid_r <= 1'b0;
      issue_power_read_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (o_issue) since_issue_r <= '0;
      else if (!issue_ready) since_issue_r <= since_issue_r + 1'b1;
      if (round_start) since_round_r <= '0;
      else if (since_round_r != GAP_W'(TW_DEP_GAP)) since_round_r <= since_round_r + 1'b1;
      issue_valid_r <= o_issue;
      issue_power_read_r <= o_issue && power_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      squares_r <= '0;
      chain_r <= '0;
      transform_r <= '0;
      entry_half_r <= 1'b0;
      round_r <= '0;
      k_r <= '0;
      square_pending_r <= 1'b0;
      round_open_r <= 1'b0;
      batch_r <= '0;
    end else begin
      squares_r <= squares_nxt;
      chain_r <= chain_nxt;
      transform_r <= transform_nxt;
      entry_half_r <= entry_half_nxt;
      round_r <= round_nxt;
      k_r <= k_nxt;
      square_pending_r <= square_pending_nxt;
      round_open_r <= round_open_nxt;
      batch_r <= batch_nxt;
    end
  end

  // operands
  always_ff @(posedge i_clk) begin
    issue_sel_a_r <= sel_a;
    issue_sel_b_r <= sel_b;
    issue_power_raddr_r <= power_raddr;
    issue_tag_r <= o_issue_tag;
    p1_sel_a_r <= issue_sel_a_r;
    p1_sel_b_r <= issue_sel_b_r;
    p2_sel_a_r <= p1_sel_a_r;
    p2_sel_b_r <= p1_sel_b_r;
    power_data_r <= power_rdata;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STREAM_IDLE && i_start) step_r <= i_coset ? i_coset_step : i_root;
    else if (reload_root) step_r <= i_root;
    else if (i_product_valid && i_product_tag.step_capture) step_r <= i_product;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STREAM_IDLE && i_start) start_r <= i_factor_start;
    else if (i_product_valid && i_product_tag.start_capture) start_r <= i_product;
  end

  bnt_ram_1r1w #(
      .WIDTH(FIELD_W),
      .DEPTH(1 << POWER_ADDR_W)
  ) u_powers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_product_valid && i_product_tag.power_write),
      .i_waddr(i_product_tag.power_addr),
      .i_wdata(i_product),
      .i_re   (issue_power_read_r),
      .i_raddr(issue_power_raddr_r),
      .o_rdata(power_rdata)
  );

  always_comb begin
    case (p2_sel_a_r)
      SA_TABLE: o_operand_a = i_table_data;
      SA_ONE:   o_operand_a = MONT_ONE;
      SA_START: o_operand_a = start_r;
      SA_POWER: o_operand_a = power_data_r;
      SA_STEP:  o_operand_a = step_r;
      default:  o_operand_a = MONT_ONE;
    endcase
    case (p2_sel_b_r)
      SB_ONE:   o_operand_b = MONT_ONE;
      SB_POWER: o_operand_b = power_data_r;
      SB_STEP:  o_operand_b = step_r;
      default:  o_operand_b = MONT_ONE;
    endcase
  end

  assign o_factor_ready = state_r == STREAM_READY;
  assign o_busy = state_r != STREAM_IDLE;

`ifndef SYNTHESIS
  // results still in the multiplier
  logic [(1<<POWER_ADDR_W)-1:0] power_pending_r;
  logic step_pending_r;
  logic start_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_pending_r <= '0;
      step_pending_r  <= 1'b0;
      start_pending_r <= 1'b0;
    end else begin
      if (issue_valid_r && issue_tag_r.power_write) power_pending_r[issue_tag_r.power_addr] <= 1'b1;
      if (i_product_valid && i_product_tag.power_write) begin
        power_pending_r[i_product_tag.power_addr] <= 1'b0;
      end
      if (issue_valid_r && issue_tag_r.step_capture) step_pending_r <= 1'b1;
      else if (i_product_valid && i_product_tag.step_capture) step_pending_r <= 1'b0;
      if (issue_valid_r && issue_tag_r.start_capture) start_pending_r <= 1'b1;
      else if (i_product_valid && i_product_tag.start_capture) start_pending_r <= 1'b0;
    end
  end

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STREAM_IDLE)
  else $error("stream started while one is open");

  a_power_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_power_read_r |-> !power_pending_r[issue_power_raddr_r])
  else $error("power %0d read before its product is written", issue_power_raddr_r);

  a_step_read_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r && (issue_sel_a_r == SA_STEP || issue_sel_b_r == SB_STEP) |-> !step_pending_r)
  else $error("step register read before its product returns");

  a_start_read_after_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r && issue_sel_a_r == SA_START |-> !start_pending_r)
  else $error("start register read before its product returns");

  a_root_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reload_root |-> !step_pending_r && !(i_product_valid && i_product_tag.step_capture))
  else $error("root reloaded while a square of the generator is in flight");

  a_ready_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_factor_ready |-> !issue_valid_r && power_pending_r == '0 && !step_pending_r &&
      !start_pending_r)
  else $error("batch table offered with products in flight");

  a_used_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_factor_used |-> o_factor_ready)
  else $error("factor table used before it is ready");
`endif

endmodule
