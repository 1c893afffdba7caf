module bnt_msm_sched_formal
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 4,
    parameter logic [MSM_MAX_W-1:0] MODULUS = 13,
    parameter int unsigned WINDOW_BITS = 2,
    parameter int unsigned WINDOWS_PER_PASS = 2,
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned RESET_CYCLES = 1,
    localparam int unsigned POINT_W = 3 * FIELD_W,
    localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1,
    localparam int unsigned ADDR_W = PASS_WINDOW_W + BUCKET_INDEX_W
) (
    input logic i_clk,

    // recoder
    input logic                      i_valid,
    input logic [       FIELD_W-1:0] i_x,
    input logic [       FIELD_W-1:0] i_y,
    input logic [ PASS_WINDOW_W-1:0] i_window,
    input logic [BUCKET_INDEX_W-1:0] i_bucket,
    input logic                      i_negative,

    // bucket RAM data and adder sums
    input logic [      POINT_W-1:0] i_rd_point,
    input logic                     i_return,
    input logic [       ADDR_W-1:0] i_return_addr,
    input logic                     i_other,
    input logic [              1:0] i_other_kind,
    input logic [PADD_TARGET_W-1:0] i_other_target,
    input logic [      POINT_W-1:0] i_sum,

    // symbolic class and watched queue entry
    input logic [FIELD_W-1:0] i_class_x,
    input logic [FIELD_W-1:0] i_class_y,
    input logic [ ADDR_W-1:0] i_class_addr,
    input logic               i_watch,

    output logic o_rst_n,
    output logic o_env_window,
    output logic o_env_return,
    output logic o_ok_bucket,
    output logic o_ok_once,
    output logic o_ok_wait,
    output logic o_ok_state
);

  localparam int unsigned BUCKETS = msm_buckets(WINDOW_BITS);
  localparam int unsigned ENTRIES = WINDOWS_PER_PASS * BUCKETS;
  localparam int unsigned ADDRS = 1 << ADDR_W;
  localparam int unsigned BUSY_W = $clog2(ENTRIES);
  localparam int unsigned SLOTS = QUEUE_DEPTH + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned HELD_MAX = 2 + QUEUE_DEPTH + 3;
  localparam int unsigned QUEUE_WAIT_MAX = 2 * QUEUE_DEPTH - 3;
  localparam int unsigned STREAM_WAIT_MAX = QUEUE_DEPTH;
  localparam logic [FIELD_W-1:0] Q = MODULUS[FIELD_W-1:0];
  localparam logic [FIELD_W-1:0] R_MOD = FIELD_W'(msm_r_mod(MODULUS, FIELD_W));

  // field offsets of the scheduler's stream item and retry entry, low bits first
  localparam int unsigned ITEM_BUCKET_LSB = 1;
  localparam int unsigned ITEM_WINDOW_LSB = ITEM_BUCKET_LSB + BUCKET_INDEX_W;
  localparam int unsigned ITEM_X_LSB = ITEM_WINDOW_LSB + PASS_WINDOW_W;
  localparam int unsigned ITEM_Y_LSB = ITEM_X_LSB + FIELD_W;
  localparam int unsigned ENTRY_SLOT_LSB = 1 + ADDR_W;

  logic [1:0] reset_count_r = '0;
  logic rst_n;

  // scheduler ports
  logic ready;
  logic rd_valid;
  logic [ADDR_W-1:0] rd_addr;
  logic add_valid;
  logic [POINT_W-1:0] add_p1;
  logic [POINT_W-1:0] add_p2;
  padd_tag_t add_tag;
  logic sum_valid;
  padd_tag_t sum_tag;
  logic wr_valid;
  logic [ADDR_W-1:0] wr_addr;
  logic [POINT_W-1:0] wr_point;
  logic idle;
  logic issue;
  logic retry;
  logic accept;

  // bucket RAM read pipeline
  logic [1:0] rd_valid_r;
  logic [1:0][ADDR_W-1:0] rd_addr_r;

  // accumulations between bucket read and write-back, and those inside the adder
  logic [ADDRS-1:0] owned_r;
  logic [ADDRS-1:0] pending_r;

  // symbolic class of items, and counts of items held
  logic [FIELD_W-1:0] class_x_r;
  logic [FIELD_W-1:0] class_y_r;
  logic [ADDR_W-1:0] class_addr_r;
  logic [COUNT_W-1:0] held_r;
  logic [COUNT_W-1:0] held_class_r;
  logic in_class;
  logic out_class;

  // watched retry entry and the waits
  logic track_valid_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic [ADDR_W-1:0] track_addr_r;
  logic [COUNT_W-1:0] track_wait_r;
  logic [COUNT_W-1:0] stream_wait_r;
  logic track_start;
  logic track_issue;
  logic track_free;
  logic stream_free;

  // a reset of RESET_CYCLES at the start, more than one in simulation, where the unit's own
  // assertions take a reset that ends on the first edge as already over
  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n = reset_count_r == 2'(RESET_CYCLES);
  assign o_rst_n = rst_n;

  // sums of the reducer's kinds pass by in cycles without an accumulation sum
  assign sum_valid = i_return || i_other;

  always_comb begin
    sum_tag.kind   = padd_kind_e'(i_other_kind);
    sum_tag.target = i_other_target;
    if (i_other_kind == PADD_ACCUMULATE) sum_tag.kind = PADD_REDUCE;
    if (i_return) begin
      sum_tag.kind   = PADD_ACCUMULATE;
      sum_tag.target = PADD_TARGET_W'(i_return_addr);
    end
  end

  bnt_msm_sched #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .QUEUE_DEPTH     (QUEUE_DEPTH)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_valid    (i_valid),
      .o_ready    (ready),
      .i_x        (i_x),
      .i_y        (i_y),
      .i_window   (i_window),
      .i_bucket   (i_bucket),
      .i_negative (i_negative),
      .o_rd_valid (rd_valid),
      .o_rd_addr  (rd_addr),
      .i_rd_valid (rd_valid_r[1]),
      .i_rd_point (i_rd_point),
      .o_add_valid(add_valid),
      .o_add_p1   (add_p1),
      .o_add_p2   (add_p2),
      .o_add_tag  (add_tag),
      .i_sum_valid(sum_valid),
      .i_sum      (i_sum),
      .i_sum_tag  (sum_tag),
      .o_wr_valid (wr_valid),
      .o_wr_addr  (wr_addr),
      .o_wr_point (wr_point),
      .o_idle     (idle),
      .o_issue    (issue),
      .o_retry    (retry)
  );

  assign accept = i_valid && ready;

  // rules of the neighbours
  assign o_env_window = !i_valid || 32'(i_window) < WINDOWS_PER_PASS;
  assign o_env_return = !i_return || (pending_r[i_return_addr] && !i_other);

  function automatic logic [FIELD_W-1:0] negate(input logic [FIELD_W-1:0] y, input logic negative);
    return (negative && y != '0) ? Q - y : y;
  endfunction

  function automatic logic is_class(input logic [ADDR_W-1:0] addr, input logic [FIELD_W-1:0] x,
                                    input logic [FIELD_W-1:0] y_out);
    return addr == class_addr_r && x == class_x_r && y_out == class_y_r;
  endfunction

  function automatic logic item_class(input logic [ITEM_Y_LSB+FIELD_W-1:0] item);
    return is_class(
        {
          item[ITEM_WINDOW_LSB+:PASS_WINDOW_W], item[ITEM_BUCKET_LSB+:BUCKET_INDEX_W]
        },
        item[ITEM_X_LSB+:FIELD_W],
        negate(
            item[ITEM_Y_LSB+:FIELD_W], item[0])
    );
  endfunction

  assign in_class = is_class({i_window, i_bucket}, i_x, negate(i_y, i_negative));
  assign out_class = is_class(
      ADDR_W'(add_tag.target), add_p2[FIELD_W-1:0], add_p2[2*FIELD_W-1:FIELD_W]
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      class_x_r <= i_class_x;
      class_y_r <= i_class_y;
      class_addr_r <= i_class_addr;
    end
  end

  // reference state from the ports
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      rd_valid_r <= '0;
      owned_r <= '0;
      pending_r <= '0;
      held_r <= '0;
      held_class_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[0], rd_valid};
      for (int addr = 0; addr < ADDRS; addr++) begin
        if (wr_valid && wr_addr == ADDR_W'(addr)) begin
          owned_r[addr]   <= 1'b0;
          pending_r[addr] <= 1'b0;
        end
        if (rd_valid && rd_addr == ADDR_W'(addr)) owned_r[addr] <= 1'b1;
        if (add_valid && ADDR_W'(add_tag.target) == ADDR_W'(addr)) pending_r[addr] <= 1'b1;
      end
      held_r <= held_r + COUNT_W'(accept) - COUNT_W'(add_valid);
      held_class_r <= held_class_r + COUNT_W'(accept && in_class) -
          COUNT_W'(add_valid && out_class);
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= {rd_addr_r[0], rd_addr};
  end

  // one accumulation per bucket from its read to its write-back, read after the last write
  assign o_ok_bucket = !rst_n || ((!rd_valid || (!owned_r[rd_addr] &&
      !(wr_valid && wr_addr == rd_addr))) && add_valid == rd_valid_r[1] &&
      (!add_valid || (add_tag.kind == PADD_ACCUMULATE &&
      add_tag.target == PADD_TARGET_W'(rd_addr_r[1]) && add_p1 == i_rd_point && add_p2[3*FIELD_W-1:2*FIELD_W] == R_MOD)));

  // every class leaves as often as it entered, and nothing is held when idle
  assign o_ok_once = !rst_n || ((!(add_valid && out_class) || held_class_r != '0) &&
      held_class_r <= COUNT_W'(HELD_MAX) && (!idle || (held_r == '0 && held_class_r == '0)));

  // The watched entry is followed through the queue: a rotation of the head behind it or a
  // head issue moves it up, and a rotation of the entry itself puts it last.
  assign track_start = u_dut.push_stream && i_watch && !track_valid_r;
  assign track_issue = track_valid_r && track_ahead_r == '0 && u_dut.issue_head;
  assign track_free = track_valid_r && !u_dut.busy_r[BUSY_W'(track_addr_r)];
  assign stream_free = u_dut.stream_valid && !u_dut.busy_r[u_dut.stream_index];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      track_valid_r <= 1'b0;
      track_ahead_r <= '0;
      track_wait_r  <= '0;
      stream_wait_r <= '0;
    end else begin
      if (track_start) begin
        track_valid_r <= 1'b1;
        track_ahead_r <= COUNT_W'(u_dut.u_queue.count_r) - COUNT_W'(u_dut.issue_head);
      end else if (track_issue) begin
        track_valid_r <= 1'b0;
      end else if (track_valid_r && track_ahead_r == '0 && u_dut.rotate) begin
        track_ahead_r <= COUNT_W'(u_dut.u_queue.count_r) - 1'b1;
      end else if (track_valid_r && u_dut.queue_pop) begin
        track_ahead_r <= track_ahead_r - 1'b1;
      end
      track_wait_r  <= (track_free && !track_issue) ? track_wait_r + 1'b1 : '0;
      stream_wait_r <= (stream_free && !u_dut.stream_pop) ? stream_wait_r + 1'b1 : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) track_addr_r <= {u_dut.stream.window, u_dut.stream.bucket};
  end

  // an entry whose bucket stays free issues within 2 QUEUE_DEPTH - 1 cycles, an input item
  // within QUEUE_DEPTH + 1
  assign o_ok_wait = !rst_n || (track_wait_r <= COUNT_W'(QUEUE_WAIT_MAX) &&
      stream_wait_r <= COUNT_W'(STREAM_WAIT_MAX) &&
      (!track_issue || {u_dut.head.window, u_dut.head.bucket} == track_addr_r));

  // scheduler state against the reference, which makes the properties inductive
  logic [COUNT_W-1:0] stream_count;
  logic [COUNT_W-1:0] queue_count;
  logic [COUNT_W-1:0] occupancy;
  logic [COUNT_W-1:0] class_count;
  logic [COUNT_W-1:0] busy_count;
  logic [COUNT_W-1:0] owners;
  logic [ADDRS-1:0] stage_owned;
  logic [SLOTS-1:0] slot_used;
  logic slots_ok;
  logic entries_ok;
  logic track_ok;
  logic [ITEM_Y_LSB+FIELD_W-1:0] stream_item;
  logic [ENTRY_SLOT_LSB+SLOT_W-1:0] queue_entry;
  logic [2*FIELD_W-1:0] slot_data;
  logic [FIELD_W-1:0] point_x;
  logic [FIELD_W-1:0] point_y;

  assign stream_count = COUNT_W'(u_dut.u_stream.count_r);
  assign queue_count = COUNT_W'(u_dut.u_queue.count_r);
  assign occupancy = stream_count + queue_count + COUNT_W'(u_dut.issue_valid_r) +
      COUNT_W'(u_dut.low_valid_r) + COUNT_W'(u_dut.out_valid_r);
  assign point_x = u_dut.issue_retry_r ? u_dut.slot_point[FIELD_W-1:0] : u_dut.issue_x_r;
  assign point_y = u_dut.issue_retry_r ? u_dut.slot_point[2*FIELD_W-1:FIELD_W] : u_dut.issue_y_r;

  always_comb begin
    class_count = '0;
    slot_used = '0;
    slots_ok = 1'b1;
    entries_ok = 1'b1;
    track_ok = 1'b1;
    for (int i = 0; i < 2; i++) begin
      stream_item = u_dut.u_stream.entry_r[(32'(u_dut.u_stream.rd_ptr_r)+i)%2];
      if (i < 32'(stream_count)) begin
        if (item_class(stream_item)) class_count = class_count + 1'b1;
        if (32'(stream_item[ITEM_WINDOW_LSB+:PASS_WINDOW_W]) >= WINDOWS_PER_PASS) begin
          entries_ok = 1'b0;
        end
      end
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_entry = u_dut.u_queue.entry_r[(32'(u_dut.u_queue.rd_ptr_r)+i)%QUEUE_DEPTH];
      slot_data   = u_dut.u_slots.g_flops.mem[queue_entry[ENTRY_SLOT_LSB+:SLOT_W]];
      if (i < 32'(queue_count)) begin
        if (32'(queue_entry[ENTRY_SLOT_LSB+:SLOT_W]) >= SLOTS ||
            slot_used[queue_entry[ENTRY_SLOT_LSB+:SLOT_W]]) begin
          slots_ok = 1'b0;
        end
        slot_used[queue_entry[ENTRY_SLOT_LSB+:SLOT_W]] = 1'b1;
        if (is_class(
                queue_entry[1+:ADDR_W],
                slot_data[FIELD_W-1:0],
                negate(
                    slot_data[2*FIELD_W-1:FIELD_W], queue_entry[0])
            )) begin
          class_count = class_count + 1'b1;
        end
        if (32'(queue_entry[1+BUCKET_INDEX_W+:PASS_WINDOW_W]) >= WINDOWS_PER_PASS) begin
          entries_ok = 1'b0;
        end
        if (track_valid_r && i == 32'(track_ahead_r) && queue_entry[1+:ADDR_W] != track_addr_r) begin
          track_ok = 1'b0;
        end
      end
    end
    if (u_dut.issue_valid_r && is_class(
            u_dut.issue_addr_r, point_x, negate(point_y, u_dut.issue_negative_r)
        )) begin
      class_count = class_count + 1'b1;
    end
    if (u_dut.low_valid_r && is_class(
            u_dut.low_addr_r,
            u_dut.low_x_r,
            negate(
                {u_dut.low_y_high_r, u_dut.low_y_low_r}, u_dut.low_negative_r)
        )) begin
      class_count = class_count + 1'b1;
    end
    if (u_dut.out_valid_r && is_class(u_dut.out_addr_r, u_dut.out_x_r, u_dut.out_y_r)) begin
      class_count = class_count + 1'b1;
    end
  end

  always_comb begin
    busy_count = '0;
    stage_owned = '0;
    owners = '0;
    for (int addr = 0; addr < ENTRIES; addr++) begin
      if (u_dut.busy_r[addr]) busy_count = busy_count + 1'b1;
    end
    if (u_dut.low_valid_r) stage_owned[u_dut.low_addr_r] = 1'b1;
    if (u_dut.out_valid_r) stage_owned[u_dut.out_addr_r] = 1'b1;
    for (int addr = 0; addr < ADDRS; addr++) owners = owners + COUNT_W'(pending_r[addr]);
    owners = owners + COUNT_W'(u_dut.low_valid_r) + COUNT_W'(u_dut.out_valid_r);
  end

  function automatic logic busy_matches();
    for (int addr = 0; addr < ADDRS; addr++) begin
      if (addr < ENTRIES) begin
        if (u_dut.busy_r[addr] != (owned_r[addr] || (rd_valid && rd_addr == ADDR_W'(addr)))) begin
          return 1'b0;
        end
      end else if (owned_r[addr] || pending_r[addr]) begin
        return 1'b0;
      end
      if (owned_r[addr] != (pending_r[addr] || stage_owned[addr])) return 1'b0;
      if (pending_r[addr] && (u_dut.low_valid_r && u_dut.low_addr_r == ADDR_W'(addr) ||
                              u_dut.out_valid_r && u_dut.out_addr_r == ADDR_W'(addr))) begin
        return 1'b0;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (u_dut.free_r[slot] == slot_used[slot]) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign o_ok_state = !rst_n || (held_r == occupancy && held_class_r == class_count && slots_ok && entries_ok && busy_matches() &&
      !(u_dut.low_valid_r && u_dut.out_valid_r && u_dut.low_addr_r == u_dut.out_addr_r) &&
      COUNT_W'(u_dut.inflight_r) == busy_count && owners + COUNT_W'(rd_valid) == busy_count &&
      rd_valid == u_dut.issue_valid_r && rd_valid_r[0] == u_dut.low_valid_r &&
      rd_valid_r[1] == u_dut.out_valid_r && (!u_dut.low_valid_r || rd_addr_r[0] == u_dut.low_addr_r) &&
      (!u_dut.out_valid_r || rd_addr_r[1] == u_dut.out_addr_r) &&
      stream_count <= 2 && queue_count <= COUNT_W'(QUEUE_DEPTH) &&
      32'(u_dut.u_queue.rd_ptr_r) < QUEUE_DEPTH && 32'(u_dut.u_stream.rd_ptr_r) < 2 &&
      32'(u_dut.u_queue.wr_ptr_r) == (32'(u_dut.u_queue.rd_ptr_r) + 32'(queue_count)) % QUEUE_DEPTH &&
      32'(u_dut.u_stream.wr_ptr_r) == (32'(u_dut.u_stream.rd_ptr_r) + 32'(stream_count)) % 2 &&
      (!track_valid_r || (track_ahead_r < queue_count && track_ok &&
      track_wait_r + 2 * track_ahead_r + 2 <= COUNT_W'(QUEUE_DEPTH) + queue_count)) &&
      (track_valid_r || track_wait_r == '0) &&
      stream_wait_r + queue_count <= COUNT_W'(QUEUE_DEPTH) &&
      (stream_wait_r == '0 || u_dut.stream_valid));

endmodule
