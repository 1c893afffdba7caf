module bnt_msm_sched
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned QUEUE_DEPTH = RETRY_DEPTH,
    localparam int unsigned POINT_W = 3 * FIELD_W,
    localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1,
    localparam int unsigned ADDR_W = PASS_WINDOW_W + BUCKET_INDEX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_valid,
    output logic                      o_ready,
    input  logic [       FIELD_W-1:0] i_x,
    input  logic [       FIELD_W-1:0] i_y,
    input  logic [ PASS_WINDOW_W-1:0] i_window,
    input  logic [BUCKET_INDEX_W-1:0] i_bucket,
    input  logic                      i_negative,

    output logic               o_rd_valid,
    output logic [ ADDR_W-1:0] o_rd_addr,
    input  logic               i_rd_valid,
    input  logic [POINT_W-1:0] i_rd_point,

    output logic                    o_add_valid,
    output logic      [POINT_W-1:0] o_add_p1,
    output logic      [POINT_W-1:0] o_add_p2,
    output padd_tag_t               o_add_tag,
    input  logic                    i_sum_valid,
    input  logic      [POINT_W-1:0] i_sum,
    input  padd_tag_t               i_sum_tag,

    output logic               o_wr_valid,
    output logic [ ADDR_W-1:0] o_wr_addr,
    output logic [POINT_W-1:0] o_wr_point,

    output logic o_idle,
    output logic o_issue,
    output logic o_retry
);

  localparam int unsigned BUCKETS = msm_buckets(WINDOW_BITS);
  localparam int unsigned ENTRIES = WINDOWS_PER_PASS * BUCKETS;
  localparam int unsigned BUSY_W = $clog2(ENTRIES);
  // one slot more than the queue holds, so a push never takes the slot that the head is read from
  localparam int unsigned SLOTS = QUEUE_DEPTH + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned LOW_W = FIELD_W / 2;
  localparam int unsigned HIGH_W = FIELD_W - LOW_W;
  localparam logic [FIELD_W-1:0] Q = MODULUS[FIELD_W-1:0];
  localparam logic [FIELD_W-1:0] R_MOD = FIELD_W'(msm_r_mod(MODULUS, FIELD_W));

  if (QUEUE_DEPTH < 2 || QUEUE_DEPTH > 64) begin : g_depth_check
    $error("QUEUE_DEPTH %0d is outside 2 to 64", QUEUE_DEPTH);
  end
  if (ADDR_W > PADD_TARGET_W) begin : g_tag_check
    $error("bucket address of %0d bits does not fit the adder tag", ADDR_W);
  end

  typedef struct packed {
    logic [FIELD_W-1:0]        y;
    logic [FIELD_W-1:0]        x;
    logic [PASS_WINDOW_W-1:0]  window;
    logic [BUCKET_INDEX_W-1:0] bucket;
    logic                      negative;
  } item_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic [PASS_WINDOW_W-1:0]  window;
    logic [BUCKET_INDEX_W-1:0] bucket;
    logic                      negative;
  } retry_t;

  // stream input
  item_t item_in;
  item_t stream;
  logic stream_empty;
  logic stream_full;
  logic stream_valid;
  logic stream_pop;

  // retry queue
  retry_t head;
  retry_t push_entry;
  logic head_empty;
  logic queue_full;
  logic queue_push;
  logic queue_pop;
  logic [SLOTS-1:0] free_r;
  logic [SLOTS-1:0] free_nxt;
  logic [SLOT_W-1:0] free_slot;
  logic [2*FIELD_W-1:0] slot_point;

  // decision
  logic [ENTRIES-1:0] busy_r;
  logic [ENTRIES-1:0] busy_nxt;
  logic [BUSY_W-1:0] head_index;
  logic [BUSY_W-1:0] stream_index;
  logic head_free;
  logic stream_free;
  logic stream_busy;
  logic issue_head;
  logic issue_stream;
  logic push_stream;
  logic rotate;
  logic issue;
  logic [ADDR_W-1:0] issue_addr;
  logic [COUNT_W-1:0] inflight_r;

  // issue pipeline: bucket read, then the point's y negated over two stages
  logic issue_valid_r;
  logic [ADDR_W-1:0] issue_addr_r;
  logic issue_negative_r;
  logic issue_retry_r;
  logic [FIELD_W-1:0] issue_x_r;
  logic [FIELD_W-1:0] issue_y_r;
  logic [FIELD_W-1:0] point_x;
  logic [FIELD_W-1:0] point_y;

  logic low_valid_r;
  logic [ADDR_W-1:0] low_addr_r;
  logic low_negative_r;
  logic [FIELD_W-1:0] low_x_r;
  logic [HIGH_W-1:0] low_y_high_r;
  logic [LOW_W-1:0] low_y_low_r;
  logic [LOW_W-1:0] low_minus_r;
  logic low_carry_r;
  logic low_zero_r;
  logic [LOW_W-1:0] minus_low;
  logic minus_carry;

  logic [HIGH_W-1:0] minus_high;
  logic unused_carry;
  logic out_valid_r;
  logic [ADDR_W-1:0] out_addr_r;
  logic [FIELD_W-1:0] out_x_r;
  logic [FIELD_W-1:0] out_y_r;

  // stream input, registered ready
  assign item_in = '{y: i_y, x: i_x, window: i_window, bucket: i_bucket, negative: i_negative};

  bnt_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(2)
  ) u_stream (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid && o_ready),
      .i_data (item_in),
      .i_pop  (stream_pop),
      .o_data (stream),
      .o_empty(stream_empty),
      .o_full (stream_full)
  );

  assign o_ready = !stream_full;
  assign stream_valid = !stream_empty;

  // decision
  assign head_index = BUSY_W'({head.window, head.bucket});
  assign stream_index = BUSY_W'({stream.window, stream.bucket});
  assign head_free = !head_empty && !busy_r[head_index];
  assign stream_free = stream_valid && !busy_r[stream_index];
  assign stream_busy = stream_valid && busy_r[stream_index];

  assign issue_head = head_free;
  assign issue_stream = !head_free && stream_free;
  assign push_stream = stream_busy && (issue_head || !queue_full);
  // a blocked head moves to the tail whenever the stream leaves the queue's push port free, so
  // that one busy bucket at the head does not hold back the entries behind it. the top window
  // has few buckets and fills the queue with them otherwise.
  assign rotate = !head_empty && !head_free && !push_stream;
  assign issue = issue_head || issue_stream;
  assign issue_addr = issue_head ? {head.window, head.bucket} : {stream.window, stream.bucket};
  assign stream_pop = issue_stream || push_stream;

  // retry queue of bucket addresses, with the points in a slot RAM
  always_comb begin
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_r[slot]) free_slot = SLOT_W'(slot);
    end
  end

  assign queue_push = push_stream || rotate;
  assign queue_pop = issue_head || rotate;
  assign push_entry = rotate ? head : '{
          slot: free_slot,
          window: stream.window,
          bucket: stream.bucket,
          negative: stream.negative
      };

  bnt_fifo #(
      .WIDTH($bits(retry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (push_entry),
      .i_pop  (queue_pop),
      .o_data (head),
      .o_empty(head_empty),
      .o_full (queue_full)
  );

  always_comb begin
    free_nxt = free_r;
    if (push_stream) free_nxt[free_slot] = 1'b0;
    if (issue_head) free_nxt[head.slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_r <= '1;
    else free_r <= free_nxt;
  end

  bnt_ram_1r1w #(
      .WIDTH(2 * FIELD_W),
      .DEPTH(SLOTS)
  ) u_slots (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (push_stream),
      .i_waddr(free_slot),
      .i_wdata({stream.y, stream.x}),
      .i_re   (issue_head),
      .i_raddr(head.slot),
      .o_rdata(slot_point)
  );

  // busy bitmap, cleared by the write-back so the next read comes a cycle after the write
  always_comb begin
    busy_nxt = busy_r;
    if (o_wr_valid) busy_nxt[BUSY_W'(o_wr_addr)] = 1'b0;
    if (issue) busy_nxt[BUSY_W'(issue_addr)] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      inflight_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      inflight_r <= inflight_r + COUNT_W'(issue) - COUNT_W'(o_wr_valid);
    end
  end

  // issue register, which reads the bucket
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issue_valid_r <= 1'b0;
    else issue_valid_r <= issue;
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_addr_r <= issue_addr;
      issue_negative_r <= issue_head ? head.negative : stream.negative;
      issue_retry_r <= issue_head;
      issue_x_r <= stream.x;
      issue_y_r <= stream.y;
    end
  end

  assign o_rd_valid = issue_valid_r;
  assign o_rd_addr = issue_addr_r;
  assign point_x = issue_retry_r ? slot_point[FIELD_W-1:0] : issue_x_r;
  assign point_y = issue_retry_r ? slot_point[2*FIELD_W-1:FIELD_W] : issue_y_r;

  // q - y, low half
  bnt_prefix_adder #(
      .WIDTH(LOW_W)
  ) u_minus_low (
      .i_a    (Q[LOW_W-1:0]),
      .i_b    (~point_y[LOW_W-1:0]),
      .i_carry(1'b1),
      .o_sum  (minus_low),
      .o_carry(minus_carry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) low_valid_r <= 1'b0;
    else low_valid_r <= issue_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid_r) begin
      low_addr_r <= issue_addr_r;
      low_negative_r <= issue_negative_r;
      low_x_r <= point_x;
      low_y_high_r <= point_y[FIELD_W-1:LOW_W];
      low_y_low_r <= point_y[LOW_W-1:0];
      low_minus_r <= minus_low;
      low_carry_r <= minus_carry;
      low_zero_r <= point_y[LOW_W-1:0] == '0;
    end
  end

  // q - y, high half, with y = 0 kept at 0 because q is not canonical
  bnt_prefix_adder #(
      .WIDTH(HIGH_W)
  ) u_minus_high (
      .i_a    (Q[FIELD_W-1:LOW_W]),
      .i_b    (~low_y_high_r),
      .i_carry(low_carry_r),
      .o_sum  (minus_high),
      .o_carry(unused_carry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= low_valid_r;
  end

  always_ff @(posedge i_clk) begin
    if (low_valid_r) begin
      out_addr_r <= low_addr_r;
      out_x_r <= low_x_r;
      if (!low_negative_r) out_y_r <= {low_y_high_r, low_y_low_r};
      else if (low_zero_r && low_y_high_r == '0) out_y_r <= '0;
      else out_y_r <= {minus_high, low_minus_r};
    end
  end

  // adder issue, meeting the bucket read data
  assign o_add_valid = out_valid_r;
  assign o_add_p1 = i_rd_point;
  assign o_add_p2 = {R_MOD, out_y_r, out_x_r};
  assign o_add_tag = '{kind: PADD_ACCUMULATE, target: PADD_TARGET_W'(out_addr_r)};

  // write-back
  assign o_wr_valid = i_sum_valid && i_sum_tag.kind == PADD_ACCUMULATE;
  assign o_wr_addr = ADDR_W'(i_sum_tag.target);
  assign o_wr_point = i_sum;

  assign o_idle = stream_empty && head_empty && inflight_r == '0;
  assign o_issue = issue;
  assign o_retry = push_stream;

`ifndef SYNTHESIS
  // additions in flight per bucket, from the adder ports
  logic [ENTRIES-1:0] pending_r;
  logic [PADD_LATENCY-1:0] sent_valid_r;
  padd_tag_t sent_tag_r[PADD_LATENCY];
  logic [31:0] items_in_r;
  logic [31:0] adds_out_r;
  logic [31:0] sums_in_r;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      sent_valid_r <= '0;
      items_in_r <= '0;
      adds_out_r <= '0;
      sums_in_r <= '0;
      queued_r <= '0;
    end else begin
      if (o_wr_valid) pending_r[BUSY_W'(o_wr_addr)] <= 1'b0;
      if (o_add_valid) pending_r[BUSY_W'(out_addr_r)] <= 1'b1;
      sent_valid_r <= {sent_valid_r[PADD_LATENCY-2:0], o_add_valid};
      items_in_r <= items_in_r + 32'(i_valid && o_ready);
      adds_out_r <= adds_out_r + 32'(o_add_valid);
      sums_in_r <= sums_in_r + 32'(o_wr_valid);
      queued_r <= queued_r + ($bits(queued_r))'(queue_push) - ($bits(queued_r))'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    sent_tag_r[0] <= o_add_tag;
    for (int stage = 1; stage < PADD_LATENCY; stage++) sent_tag_r[stage] <= sent_tag_r[stage-1];
  end

  a_one_per_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_add_valid |-> !pending_r[BUSY_W'(out_addr_r)])
  else $error("second accumulation into bucket %0h while one is in flight", out_addr_r);

  a_write_of_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> pending_r[BUSY_W'(o_wr_addr)])
  else $error("write-back to bucket %0h with no accumulation in flight", o_wr_addr);

  a_no_read_of_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_rd_valid && o_wr_valid && o_rd_addr == o_wr_addr))
  else $error("bucket %0h read in the cycle of its write", o_rd_addr);

  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !busy_r[BUSY_W'(issue_addr)])
  else $error("issue into busy bucket %0h", issue_addr);

  a_read_data_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_add_valid |-> i_rd_valid)
  else $error("bucket read data out of step with the point");

  a_adds_follow_items :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adds_out_r <= items_in_r)
  else $error("%0d additions for %0d items", adds_out_r, items_in_r);

  a_every_item_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> items_in_r == adds_out_r && adds_out_r == sums_in_r)
  else
    $error(
        "idle after %0d items, %0d additions and %0d write-backs", items_in_r, adds_out_r, sums_in_r
    );

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && !queue_pop |-> !queue_full && 32'(queued_r) < QUEUE_DEPTH)
  else $error("retry queue overflow");

  a_queue_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_pop |-> !head_empty && queued_r != '0)
  else $error("retry queue underflow");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_stream |-> free_r[free_slot])
  else $error("retry push with no free slot");

  a_sum_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid == sent_valid_r[PADD_LATENCY-1])
  else $error("accumulation sum %0s", o_wr_valid ? "early or unexpected" : "missing");

  a_sum_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid |-> i_sum_tag == sent_tag_r[PADD_LATENCY-1])
  else
    $error("accumulation sum with tag %0h, issued as %0h", i_sum_tag, sent_tag_r[PADD_LATENCY-1]);

  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      item_in
  ))
  else $error("stream item changed while held");
`endif

endmodule
