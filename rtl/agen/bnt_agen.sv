module bnt_agen
  import bnt_pkg::*;
#(
    parameter  int unsigned LANES      = 4,
    parameter  int unsigned LOG_ONCHIP = 12,
    parameter  int unsigned FIELD_W    = 256,
    localparam int unsigned LANE_TAG_W = 2 * LOG_ONCHIP + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // compute requests
    input  logic     i_cmp_valid,
    input  cmp_req_t i_cmp,
    output logic     o_cmp_ready,
    output logic     o_cmp_done,
    output logic     o_cmp_buf,

    // scratchpad
    output logic [2*LANES-1:0]                 o_crd_valid,
    output logic [2*LANES-1:0][LOG_ONCHIP-1:0] o_crd_addr,
    input  logic [2*LANES-1:0][   FIELD_W-1:0] i_crd_data,
    output logic [2*LANES-1:0]                 o_cwr_valid,
    output logic [2*LANES-1:0][LOG_ONCHIP-1:0] o_cwr_addr,
    output logic [2*LANES-1:0][   FIELD_W-1:0] o_cwr_data,

    // twiddle reads
    output logic [LANES-1:0]                 o_twr_valid,
    output logic                             o_twr_buf,
    output logic [LANES-1:0][LOG_ONCHIP-1:0] o_twr_addr,
    input  logic [LANES-1:0][   FIELD_W-1:0] i_twr_data,

    // lanes
    output logic       [LANES-1:0]                 o_lane_valid,
    output lane_mode_e                             o_lane_mode,
    output logic       [LANES-1:0][   FIELD_W-1:0] o_lane_a,
    output logic       [LANES-1:0][   FIELD_W-1:0] o_lane_b,
    output logic       [LANES-1:0][   FIELD_W-1:0] o_lane_w,
    output logic       [LANES-1:0][LANE_TAG_W-1:0] o_lane_tag,
    input  logic       [LANES-1:0]                 i_lane_valid,
    input  logic       [LANES-1:0][   FIELD_W-1:0] i_lane_a,
    input  logic       [LANES-1:0][   FIELD_W-1:0] i_lane_b,
    input  logic       [LANES-1:0][LANE_TAG_W-1:0] i_lane_tag,

    // operation counts
    output logic [2:0] o_lane_ops,
    output logic [2:0] o_scale_ops,

    // factor table handshake
    input  logic i_factor_ready,
    output logic o_factor_used
);

  localparam int unsigned ADDR_W = LOG_ONCHIP;
  localparam int unsigned ELEMENTS = 1 << LOG_ONCHIP;
  localparam int unsigned LOG_LANES = $clog2(LANES);
  localparam int unsigned LANE_W = LOG_LANES > 0 ? LOG_LANES : 1;
  // a one-lane build keeps a one-bit lane field, which must never index past lane 0
  localparam logic [LANE_W-1:0] SOURCE_MASK = LANE_W'(LANES - 1);
  localparam int unsigned PASS_W = $clog2(LOG_ONCHIP + 5);
  localparam logic [ADDR_W-1:0] COSET_BASE = ADDR_W'(1) << (LOG_ONCHIP - 1);
  localparam int unsigned LANE_OPS_W = 3;

  if (LANES != 1 && LANES != 2 && LANES != 4) begin : g_lanes_check
    $error("LANES must be 1, 2 or 4");
  end

  // pass layout: group bits, lane offsets and twiddle sharing
  typedef struct packed {
    logic                         scale;
    logic                         coset;
    logic                         factor_wait;
    logic [LOG_N_W-1:0]           stage;
    logic [ADDR_W-1:0]            mask;
    logic [ADDR_W-1:0]            pair;
    logic [LANES-1:0]             lane_on;
    logic [LANES-1:0][ADDR_W-1:0] lane_offset;
    logic [LANES-1:0]             twiddle_read;
    logic [LANES-1:0][LANE_W-1:0] twiddle_source;
    logic [ADDR_W-1:0]            last_group;
  } layout_t;

  typedef struct packed {
    logic [PASS_W-1:0]            pass;
    logic                         has_dep;
    logic [ADDR_W-1:0]            dep;
    logic                         scale;
    logic                         coset;
    logic                         factor_wait;
    logic                         ends_pass;
    logic [LANES-1:0]             lane_on;
    logic [LANES-1:0][ADDR_W-1:0] addr_a;
    logic [LANES-1:0][ADDR_W-1:0] addr_b;
    logic [LANES-1:0]             twiddle_read;
    logic [LANES-1:0][ADDR_W-1:0] twiddle_addr;
    logic [LANES-1:0][LANE_W-1:0] twiddle_source;
  } group_t;

  typedef struct packed {
    logic                         scale;
    logic                         use_const;
    logic [LANES-1:0][ADDR_W-1:0] addr_a;
    logic [LANES-1:0][ADDR_W-1:0] addr_b;
    logic [LANES-1:0][LANE_W-1:0] twiddle_source;
  } issued_t;

  // verilator lint_off UNUSEDSIGNAL
  // passes run as coset_pre, pre_scale, the stages, post_scale and coset_post
  function automatic logic [PASS_W-1:0] pass_count(input cmp_req_t req);
    return PASS_W'(req.coset_pre) + PASS_W'(req.pre_scale) + PASS_W'(req.post_scale) +
        PASS_W'(req.coset_post) + (req.skip_stages ? PASS_W'(1'b0) : PASS_W'(req.log_m));
  endfunction

  function automatic logic [1:0] residue3(input logic [LOG_N_W-1:0] value);
    logic [1:0] residue;
    residue = '0;
    for (int unsigned i = 0; i < (1 << LOG_N_W); i++) begin
      if (value == LOG_N_W'(i)) residue = 2'(i % 3);
    end
    return residue;
  endfunction

  function automatic logic [ADDR_W-1:0] count_ones(input logic [ADDR_W-1:0] value);
    logic [ADDR_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < ADDR_W; i++) count += ADDR_W'(value[i]);
    return count;
  endfunction

  // scatter the bits of value into the zero positions of mask, low first
  function automatic logic [ADDR_W-1:0] deposit(input logic [ADDR_W-1:0] value,
                                                input logic [ADDR_W-1:0] mask);
    logic [ADDR_W-1:0] result;
    int unsigned next;
    result = '0;
    next   = 0;
    for (int unsigned i = 0; i < ADDR_W; i++) begin
      if (!mask[i]) begin
        result[i] = value[next];
        next++;
      end
    end
    return result;
  endfunction

  // gather the bits of value outside mask, low first
  function automatic logic [ADDR_W-1:0] extract(input logic [ADDR_W-1:0] value,
                                                input logic [ADDR_W-1:0] mask);
    logic [ADDR_W-1:0] result;
    int unsigned next;
    result = '0;
    next   = 0;
    for (int unsigned i = 0; i < ADDR_W; i++) begin
      if (!mask[i]) begin
        result[next] = value[i];
        next++;
      end
    end
    return result;
  endfunction

  function automatic layout_t layout_of(input cmp_req_t req, input logic [PASS_W-1:0] pass);
    layout_t layout;
    logic [ADDR_W-1:0] elements_mask;
    logic [PASS_W-1:0] stage_index;
    logic [LOG_N_W-1:0] stage;
    logic [1:0][LOG_N_W-1:0] extra;
    logic [1:0] extra_below;
    logic [1:0] lane_bits;
    logic [1:0] lane_shared;
    logic [1:0] stage_residue;
    logic [PASS_W-1:0] passes_before;
    logic [ADDR_W-1:0] coset_mask;
    logic stage_pass;
    logic coset_pass;

    elements_mask = ~({ADDR_W{1'b1}} << req.log_n);
    coset_mask = ~({ADDR_W{1'b1}} << req.log_m);
    passes_before = PASS_W'(req.coset_pre) + PASS_W'(req.pre_scale);
    stage_index = pass - passes_before;
    stage_pass = !req.skip_stages && pass >= passes_before && stage_index < PASS_W'(req.log_m);
    coset_pass = (req.coset_pre && pass == '0) ||
        (req.coset_post && pass == pass_count(req) - PASS_W'(1'b1));
    stage = req.dif ? req.log_m - LOG_N_W'(1'b1) - LOG_N_W'(stage_index) : LOG_N_W'(stage_index);

    // the extra bits take the two residues mod 3 that the pair bit leaves
    stage_residue = residue3(stage);
    case (stage_residue)
      2'd0: extra = {LOG_N_W'(2'd2), LOG_N_W'(1'b1)};
      2'd1: extra = {LOG_N_W'(2'd2), LOG_N_W'(1'b0)};
      default: extra = {LOG_N_W'(1'b1), LOG_N_W'(1'b0)};
    endcase
    extra_below = {extra[1] < stage, extra[0] < stage};

    layout = '0;
    layout.scale = !stage_pass;
    layout.coset = coset_pass;
    layout.factor_wait = !stage_pass && !coset_pass && req.scale_table && req.factor_wait;
    layout.stage = stage;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (stage_pass) begin
        // lane bit k sets extra bit k, and bits past LOG_LANES are zero
        lane_bits = 2'(lane);
        if (lane_bits[0]) layout.lane_offset[lane] |= ADDR_W'(1'b1) << extra[0];
        if (lane_bits[1]) layout.lane_offset[lane] |= ADDR_W'(1'b1) << extra[1];
        lane_shared = lane_bits & extra_below;
        layout.twiddle_source[lane] = lane_shared[LANE_W-1:0];
      end else begin
        // lanes past a coset table shorter than the group share its entries
        layout.lane_offset[lane] = ADDR_W'(lane);
        layout.twiddle_source[lane] = coset_pass ? LANE_W'(ADDR_W'(lane) & coset_mask) :
            LANE_W'(lane);
      end
      layout.lane_on[lane] = (layout.lane_offset[lane] & ~elements_mask) == '0;
      layout.twiddle_read[lane] = layout.lane_on[lane] &&
          (stage_pass || coset_pass ? layout.twiddle_source[lane] == LANE_W'(lane) :
           req.scale_table);
      layout.mask |= layout.lane_offset[lane] & elements_mask;
    end
    if (stage_pass) layout.pair = ADDR_W'(1'b1) << stage;
    layout.mask |= layout.pair;
    layout.last_group = elements_mask >> count_ones(layout.mask);
    return layout;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // request
  cmp_req_t req_r;
  logic busy_r;
  logic [PASS_W-1:0] last_pass;
  logic accept;
  logic done;

  assign o_cmp_ready = !busy_r;
  assign accept = i_cmp_valid && o_cmp_ready;
  assign last_pass = pass_count(req_r) - PASS_W'(1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else if (accept) req_r <= i_cmp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) busy_r <= 1'b0;
    else if (accept) busy_r <= pass_count(i_cmp) != '0;
    else if (done) busy_r <= 1'b0;
  end

  // group generation
  logic gen_active_r;
  logic [PASS_W-1:0] gen_pass_r;
  logic [ADDR_W-1:0] gen_group_r;
  layout_t gen_layout_r;
  logic [ADDR_W-1:0] gen_prev_mask_r;
  logic gen_has_prev_r;
  logic candidate_load;
  group_t gen_group;

  always_comb begin
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] stage_low;
    logic [ADDR_W-1:0] coset_low;
    base = deposit(gen_group_r, gen_layout_r.mask);
    stage_low = ~({ADDR_W{1'b1}} << gen_layout_r.stage);
    coset_low = ~({ADDR_W{1'b1}} << req_r.log_m);
    gen_group = '0;
    gen_group.pass = gen_pass_r;
    gen_group.has_dep = gen_has_prev_r;
    gen_group.dep = extract(base | gen_layout_r.mask, gen_prev_mask_r);
    gen_group.scale = gen_layout_r.scale;
    gen_group.coset = gen_layout_r.coset;
    gen_group.factor_wait = gen_layout_r.factor_wait;
    gen_group.ends_pass = gen_group_r == gen_layout_r.last_group;
    gen_group.lane_on = gen_layout_r.lane_on;
    gen_group.twiddle_read = gen_layout_r.twiddle_read;
    gen_group.twiddle_source = gen_layout_r.twiddle_source;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      gen_group.addr_a[lane] = base | gen_layout_r.lane_offset[lane];
      gen_group.addr_b[lane] = gen_group.addr_a[lane] | gen_layout_r.pair;
      if (gen_layout_r.coset) begin
        gen_group.twiddle_addr[lane] = COSET_BASE | (gen_group.addr_a[lane] & coset_low);
      end else if (gen_layout_r.scale) begin
        gen_group.twiddle_addr[lane] = gen_group.addr_a[lane];
      end else begin
        gen_group.twiddle_addr[lane] = gen_layout_r.pair | (gen_group.addr_a[lane] & stage_low);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_pass_r <= '0;
      gen_group_r <= '0;
      gen_has_prev_r <= 1'b0;
    end else if (accept) begin
      gen_active_r <= pass_count(i_cmp) != '0;
      gen_pass_r <= '0;
      gen_group_r <= '0;
      gen_has_prev_r <= 1'b0;
    end else if (gen_active_r && candidate_load) begin
      if (gen_group_r != gen_layout_r.last_group) begin
        gen_group_r <= gen_group_r + ADDR_W'(1'b1);
      end else begin
        gen_group_r <= '0;
        gen_pass_r <= gen_pass_r + PASS_W'(1'b1);
        gen_has_prev_r <= 1'b1;
        if (gen_pass_r == last_pass) gen_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_layout_r <= '0;
      gen_prev_mask_r <= '0;
    end else if (accept) begin
      gen_layout_r <= layout_of(i_cmp, '0);
    end else if (gen_active_r && candidate_load && gen_group_r == gen_layout_r.last_group) begin
      gen_layout_r <= layout_of(req_r, gen_pass_r + PASS_W'(1'b1));
      gen_prev_mask_r <= gen_layout_r.mask;
    end
  end

  // retire pointer, one group per cycle in issue order
  logic [PASS_W-1:0] retire_pass_r;
  logic [ADDR_W-1:0] retire_group_r;
  logic [ADDR_W-1:0] retire_last_r;
  logic retire;

  assign retire = |i_lane_valid;
  assign done   = retire && retire_group_r == retire_last_r && retire_pass_r == last_pass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_pass_r  <= '0;
      retire_group_r <= '0;
    end else if (accept) begin
      retire_pass_r  <= '0;
      retire_group_r <= '0;
    end else if (retire) begin
      if (retire_group_r != retire_last_r) begin
        retire_group_r <= retire_group_r + ADDR_W'(1'b1);
      end else begin
        retire_group_r <= '0;
        retire_pass_r  <= retire_pass_r + PASS_W'(1'b1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_last_r <= '0;
    end else if (accept) begin
      retire_last_r <= layout_of(i_cmp, '0).last_group;
    end else if (retire && retire_group_r == retire_last_r) begin
      retire_last_r <= layout_of(req_r, retire_pass_r + PASS_W'(1'b1)).last_group;
    end
  end

  // candidate group, issued once the groups that produce its inputs have retired
  logic   candidate_valid_r;
  group_t candidate_r;
  logic   dep_ready;
  logic   factor_ok;
  logic   factor_spent_r;
  logic   issue;

  assign dep_ready = !candidate_r.has_dep || retire_pass_r == candidate_r.pass ||
      (retire_pass_r == candidate_r.pass - PASS_W'(1'b1) && retire_group_r > candidate_r.dep);
  assign factor_ok = !candidate_r.factor_wait || (i_factor_ready && !factor_spent_r);
  assign issue = candidate_valid_r && dep_ready && factor_ok;
  assign candidate_load = !candidate_valid_r || issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) candidate_valid_r <= 1'b0;
    else if (candidate_load) candidate_valid_r <= gen_active_r && !accept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) candidate_r <= '0;
    else if (candidate_load) candidate_r <= gen_group;
  end

  // factor table handshake, released once the last read of the pass has its data
  logic factor_last_issue;
  logic [TW_RD_LATENCY+1:0] factor_release_r;

  assign factor_last_issue = issue && candidate_r.factor_wait && candidate_r.ends_pass;
  assign o_factor_used = factor_release_r[TW_RD_LATENCY+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) factor_release_r <= '0;
    else factor_release_r <= {factor_release_r[TW_RD_LATENCY:0], factor_last_issue};
  end

  // The ready of a released table may still be high for a cycle after the pulse, so the
  // next factor pass also waits for it to drop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) factor_spent_r <= 1'b0;
    else if (factor_last_issue) factor_spent_r <= 1'b1;
    else if (!i_factor_ready && factor_release_r == '0) factor_spent_r <= 1'b0;
  end

  // scratchpad and twiddle reads
  logic [2*LANES-1:0] crd_valid_nxt;
  logic [LANES-1:0] twr_valid_nxt;
  logic [LANES-1:0] lane_on_nxt;
  issued_t issued_nxt;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      crd_valid_nxt[2*lane] = issue && candidate_r.lane_on[lane];
      crd_valid_nxt[2*lane+1] = issue && candidate_r.lane_on[lane] && !candidate_r.scale;
      twr_valid_nxt[lane] = issue && candidate_r.twiddle_read[lane];
    end
    issued_nxt.scale = candidate_r.scale;
    issued_nxt.use_const = candidate_r.scale && !candidate_r.coset && !req_r.scale_table;
    lane_on_nxt = issue ? candidate_r.lane_on : '0;
    issued_nxt.addr_a = candidate_r.addr_a;
    issued_nxt.addr_b = candidate_r.addr_b;
    issued_nxt.twiddle_source = candidate_r.twiddle_source;
  end

  logic [SPAD_RD_LATENCY:0][LANES-1:0] lane_on_r;
  issued_t issued_r[SPAD_RD_LATENCY+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_crd_valid <= '0;
      o_twr_valid <= '0;
      lane_on_r   <= '0;
    end else begin
      o_crd_valid  <= crd_valid_nxt;
      o_twr_valid  <= twr_valid_nxt;
      lane_on_r[0] <= lane_on_nxt;
      for (int unsigned stage = 1; stage <= SPAD_RD_LATENCY; stage++) begin
        lane_on_r[stage] <= lane_on_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      o_crd_addr[2*lane]   <= candidate_r.addr_a[lane];
      o_crd_addr[2*lane+1] <= candidate_r.addr_b[lane];
    end
    o_twr_addr <= candidate_r.twiddle_addr;
    o_twr_buf  <= candidate_r.scale && !candidate_r.coset ? req_r.factor_buf : req_r.stage_buf;
  end

  // lane-side control waits out the read latency
  always_ff @(posedge i_clk) begin
    issued_r[0] <= issued_nxt;
    for (int unsigned stage = 1; stage <= SPAD_RD_LATENCY; stage++) begin
      issued_r[stage] <= issued_r[stage-1];
    end
  end

  // lane inputs, straight from the read data
  issued_t lane_in;

  assign lane_in = issued_r[SPAD_RD_LATENCY];
  assign o_lane_valid = lane_on_r[SPAD_RD_LATENCY];
  assign o_lane_mode = lane_in.scale ? LANE_SCALE : req_r.dif ? LANE_DIF : LANE_DIT;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      o_lane_a[lane] = i_crd_data[2*lane];
      o_lane_b[lane] = lane_in.scale ? '0 : i_crd_data[2*lane+1];
      o_lane_w[lane] = lane_in.use_const ? req_r.scale_const[FIELD_W-1:0] :
          i_twr_data[lane_in.twiddle_source[lane]&SOURCE_MASK];
      o_lane_tag[lane] = {!lane_in.scale, lane_in.addr_b[lane], lane_in.addr_a[lane]};
    end
  end

  always_comb begin
    o_lane_ops = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) o_lane_ops += LANE_OPS_W'(o_lane_valid[lane]);
    o_scale_ops = lane_in.scale ? o_lane_ops : '0;
  end

  // write back
  logic [2*LANES-1:0] cwr_valid_nxt;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      cwr_valid_nxt[2*lane]   = i_lane_valid[lane];
      cwr_valid_nxt[2*lane+1] = i_lane_valid[lane] && i_lane_tag[lane][LANE_TAG_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cwr_valid <= '0;
      o_cmp_done  <= 1'b0;
    end else begin
      o_cwr_valid <= cwr_valid_nxt;
      o_cmp_done  <= done || (accept && pass_count(i_cmp) == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      o_cwr_addr[2*lane]   <= i_lane_tag[lane][ADDR_W-1:0];
      o_cwr_addr[2*lane+1] <= i_lane_tag[lane][2*ADDR_W-1:ADDR_W];
      o_cwr_data[2*lane]   <= i_lane_a[lane];
      o_cwr_data[2*lane+1] <= i_lane_b[lane];
    end
  end

  assign o_cmp_buf = req_r.buf_sel;

  // checks
  function automatic logic [2:0] spad_bank(input logic [ADDR_W-1:0] addr);
    logic [2:0] bank;
    bank = '0;
    for (int unsigned i = 0; i < ADDR_W; i++) bank[i%3] ^= addr[i];
    return bank;
  endfunction

  function automatic logic [1:0] twiddle_bank(input logic [2:0] entry);
    return {entry[2] ^ entry[1], entry[2] ^ entry[0]};
  endfunction

  logic read_banks_distinct;
  logic twiddle_banks_distinct;
  logic twiddle_shared;
  logic read_in_flight;

  logic [2*LANES-1:0][2:0] read_bank;
  logic [LANES-1:0][1:0] twiddle_read_bank;

  always_comb begin
    for (int unsigned port = 0; port < 2 * LANES; port++) begin
      read_bank[port] = spad_bank(o_crd_addr[port]);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      twiddle_read_bank[lane] = twiddle_bank(o_twr_addr[lane][2:0]);
    end
  end

  always_comb begin
    read_banks_distinct = 1'b1;
    for (int unsigned first = 0; first < 2 * LANES; first++) begin
      for (int unsigned second = first + 1; second < 2 * LANES; second++) begin
        if (o_crd_valid[first] && o_crd_valid[second] && read_bank[first] == read_bank[second])
        begin
          read_banks_distinct = 1'b0;
        end
      end
    end
    twiddle_banks_distinct = 1'b1;
    twiddle_shared = 1'b1;
    for (int unsigned first = 0; first < LANES; first++) begin
      for (int unsigned second = first + 1; second < LANES; second++) begin
        if (o_twr_valid[first] && o_twr_valid[second] &&
            twiddle_read_bank[first] == twiddle_read_bank[second]) begin
          twiddle_banks_distinct = 1'b0;
        end
        if (lane_on_r[0][first] && lane_on_r[0][second] && !issued_r[0].use_const &&
            o_twr_addr[first] != o_twr_addr[second] &&
            twiddle_read_bank[first] == twiddle_read_bank[second]) begin
          twiddle_banks_distinct = 1'b0;
        end
      end
      // a lane that reads no twiddle takes one read at its own entry
      if (lane_on_r[0][first] && !issued_r[0].use_const &&
          (!o_twr_valid[issued_r[0].twiddle_source[first]&SOURCE_MASK] ||
           o_twr_addr[issued_r[0].twiddle_source[first]&SOURCE_MASK] != o_twr_addr[first])) begin
        twiddle_shared = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // elements read and not yet written back
  logic [ELEMENTS-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      in_flight_r <= '0;
    end else begin
      for (int unsigned port = 0; port < 2 * LANES; port++) begin
        if (o_cwr_valid[port]) in_flight_r[o_cwr_addr[port]] <= 1'b0;
      end
      for (int unsigned port = 0; port < 2 * LANES; port++) begin
        if (o_crd_valid[port]) in_flight_r[o_crd_addr[port]] <= 1'b1;
      end
    end
  end

  always_comb begin
    read_in_flight = 1'b0;
    for (int unsigned port = 0; port < 2 * LANES; port++) begin
      if (o_crd_valid[port] && in_flight_r[o_crd_addr[port]]) read_in_flight = 1'b1;
    end
  end
`else
  assign read_in_flight = 1'b0;
`endif

  // properties
  a_read_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_banks_distinct);
  a_twiddle_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) twiddle_banks_distinct);
  a_twiddle_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) twiddle_shared);
  a_no_read_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_in_flight);
  a_lanes_retire_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> i_lane_valid[0]);
  a_no_retire_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> busy_r);
  a_cmp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmp_valid && !o_cmp_ready |=> i_cmp_valid && $stable(
      i_cmp
  ));
  a_log_m_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_cmp.skip_stages |-> i_cmp.log_m <= i_cmp.log_n);
  a_coset_table_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (i_cmp.coset_pre || i_cmp.coset_post) |-> i_cmp.log_m < LOG_N_W'(LOG_ONCHIP));

endmodule
