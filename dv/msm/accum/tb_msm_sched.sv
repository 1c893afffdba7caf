module tb_msm_sched;
  import bnt_msm_pkg::*;
  import tb_msm_group_pkg::*;

  parameter int unsigned FIELD_W = 64;
  parameter logic [383:0] MODULUS = 384'h3fffffffffffffc7;
  parameter int unsigned WINDOW_BITS = 10;
  parameter int unsigned WINDOWS_PER_PASS = 4;
  parameter int unsigned QUEUE_DEPTH = RETRY_DEPTH;
  parameter int unsigned CURVE_B = 2;

  localparam int unsigned POINT_W = 3 * FIELD_W;
  localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1;
  localparam int unsigned ADDR_W = PASS_WINDOW_W + BUCKET_INDEX_W;
  localparam int unsigned BUCKETS = 1 << BUCKET_INDEX_W;
  localparam int unsigned ENTRIES = WINDOWS_PER_PASS * BUCKETS;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned MAX_ITEMS = 4096;
  // cycles a pass may take per item, beyond the serialized worst case of one bucket
  localparam longint unsigned ITEM_LIMIT = PADD_LATENCY + 16;
  // cycles the read-back may wait for one bucket, well above the read latency
  localparam int unsigned READ_LIMIT = 64;

  typedef group#(FIELD_W, MODULUS) g;

  typedef struct {
    logic [FIELD_W-1:0] x;
    logic [FIELD_W-1:0] y;
    int unsigned window;
    int unsigned bucket;
    bit negative;
  } item_t;

  logic clk;
  logic rst_n;

  // stream
  logic item_valid;
  logic item_ready;
  logic [FIELD_W-1:0] item_x;
  logic [FIELD_W-1:0] item_y;
  logic [PASS_WINDOW_W-1:0] item_window;
  logic [BUCKET_INDEX_W-1:0] item_bucket;
  logic item_negative;

  // bucket RAM, read by the scheduler or by the bench's check
  logic clear;
  logic sched_rd_valid;
  logic [ADDR_W-1:0] sched_rd_addr;
  logic check_rd_valid;
  logic [ADDR_W-1:0] check_rd_addr;
  logic rd_valid;
  logic [POINT_W-1:0] rd_point;
  logic wr_valid;
  logic [ADDR_W-1:0] wr_addr;
  logic [POINT_W-1:0] wr_point;

  // adder
  logic padd_valid;
  logic [POINT_W-1:0] padd_p1;
  logic [POINT_W-1:0] padd_p2;
  padd_tag_t padd_tag;
  logic sum_valid;
  logic [POINT_W-1:0] sum;
  padd_tag_t sum_tag;

  logic idle;
  logic issue;
  logic retry;

  bnt_msm_sched #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .QUEUE_DEPTH     (QUEUE_DEPTH)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid   (item_valid),
      .o_ready   (item_ready),
      .i_x       (item_x),
      .i_y       (item_y),
      .i_window  (item_window),
      .i_bucket  (item_bucket),
      .i_negative(item_negative),
      .o_rd_valid     (sched_rd_valid),
      .o_rd_addr      (sched_rd_addr),
      .i_rd_valid     (rd_valid),
      .i_rd_point     (rd_point),
      .o_add_valid   (padd_valid),
      .o_add_p1      (padd_p1),
      .o_add_p2      (padd_p2),
      .o_add_tag     (padd_tag),
      .i_sum_valid    (sum_valid),
      .i_sum          (sum),
      .i_sum_tag      (sum_tag),
      .o_wr_valid     (wr_valid),
      .o_wr_addr      (wr_addr),
      .o_wr_point     (wr_point),
      .o_idle         (idle),
      .o_issue        (issue),
      .o_retry        (retry)
  );

  bnt_msm_buckets #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS)
  ) u_buckets (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_clear   (clear),
      .i_rd_valid(sched_rd_valid || check_rd_valid),
      .i_rd_addr (check_rd_valid ? check_rd_addr : sched_rd_addr),
      .o_rd_valid(rd_valid),
      .o_rd_point(rd_point),
      .i_wr_valid(wr_valid),
      .i_wr_addr (wr_addr),
      .i_wr_point(wr_point)
  );

`ifdef ACCUM_REAL_ADDER
  bnt_msm_padd #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .CURVE_B(CURVE_B)
  ) u_adder (
`else
  tb_msm_group_adder #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_adder (
`endif
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(padd_valid),
      .i_p1   (padd_p1),
      .i_p2   (padd_p2),
      .i_tag  (padd_tag),
      .o_valid(sum_valid),
      .o_sum  (sum),
      .o_tag  (sum_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // expected buckets of the pass, compared projectively for vectors of the real adder
  logic [POINT_W-1:0] expect_bucket[ENTRIES];
  bit projective;
  logic [31:0] count_mem[1];
  logic [FIELD_W-1:0] item_x_mem[MAX_ITEMS];
  logic [FIELD_W-1:0] item_y_mem[MAX_ITEMS];
  logic [31:0] item_meta_mem[MAX_ITEMS];
  logic [FIELD_W-1:0] bucket_x_mem[ENTRIES];
  logic [FIELD_W-1:0] bucket_y_mem[ENTRIES];
  logic [FIELD_W-1:0] bucket_z_mem[ENTRIES];
  item_t stream_q[$];
  int unsigned gap_percent;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  // event counts of the pass
  int unsigned items_sent;
  int unsigned adds_seen;
  int unsigned retries_seen;
  int unsigned stall_cycles;
  int unsigned rotations;
  int unsigned full_cycles;
  int unsigned retry_with_issue;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (item_valid && item_ready) items_sent++;
      if (padd_valid) adds_seen++;
      if (retry) retries_seen++;
      if (item_valid && !item_ready) stall_cycles++;
      if (u_dut.rotate) rotations++;
      if (u_dut.queue_full) full_cycles++;
      if (retry && u_dut.issue_head) retry_with_issue++;
    end
  end

  // stream driver with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
    end else if (!item_valid || item_ready) begin
      if (stream_q.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
        item_t item;
        item = stream_q.pop_front();
        item_valid <= 1'b1;
        item_x <= item.x;
        item_y <= item.y;
        item_window <= PASS_WINDOW_W'(item.window);
        item_bucket <= BUCKET_INDEX_W'(item.bucket);
        item_negative <= item.negative;
      end else begin
        item_valid <= 1'b0;
      end
    end
  end

  function automatic logic [FIELD_W-1:0] product(input logic [FIELD_W-1:0] a,
                                                  input logic [FIELD_W-1:0] b);
    logic [2*FIELD_W-1:0] wide;
    wide = {{FIELD_W{1'b0}}, a} * {{FIELD_W{1'b0}}, b};
    return FIELD_W'(wide % {{FIELD_W{1'b0}}, g::q()});
  endfunction

  // X1 Z2 = X2 Z1 and Y1 Z2 = Y2 Z1, with every point of Z = 0 the identity
  function automatic bit same_point(input logic [POINT_W-1:0] a, input logic [POINT_W-1:0] b);
    if (!projective) return a === b;
    if (g::z_of(a) == '0 || g::z_of(b) == '0) return g::z_of(a) == '0 && g::z_of(b) == '0;
    return product(g::x_of(a), g::z_of(b)) == product(g::x_of(b), g::z_of(a)) &&
        product(g::y_of(a), g::z_of(b)) == product(g::y_of(b), g::z_of(a));
  endfunction

  function automatic int unsigned address(input int unsigned window, input int unsigned bucket);
    return window * BUCKETS + bucket;
  endfunction

  // queue one item and fold it into the expected bucket
  task automatic add_item(input int unsigned window, input int unsigned bucket);
    item_t item;
    logic [POINT_W-1:0] point;
    point = g::random_affine();
    item.x = g::x_of(point);
    item.y = g::y_of(point);
    item.window = window;
    item.bucket = bucket;
    item.negative = 1'($urandom_range(0, 1));
    if (item.negative) point = g::make(item.x, g::q() - item.y, g::r_mod());
    expect_bucket[address(window, bucket)] = g::add(expect_bucket[address(window, bucket)], point);
    stream_q.push_back(item);
  endtask

  task automatic start_pass();
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    for (int i = 0; i < ENTRIES; i++) expect_bucket[i] = g::identity();
    items_sent = 0;
    adds_seen = 0;
    retries_seen = 0;
    stall_cycles = 0;
    rotations = 0;
    full_cycles = 0;
    retry_with_issue = 0;
  endtask

  // stream the queued items, drain, and read back every bucket
  task automatic run_pass(input string name, input int unsigned gaps, output bit ok,
                          output longint unsigned cycles);
    int unsigned items;
    int unsigned mismatches;
    longint unsigned start_cycle;
    longint unsigned limit;
    items = stream_q.size();
    limit = 64'(items) * ITEM_LIMIT + 1000;
    gap_percent = gaps;
    start_cycle = cycle;
    ok = 1'b1;
    do @(posedge clk); while ((stream_q.size() != 0 || item_valid || !idle) &&
        cycle - start_cycle < limit);
    cycles = cycle - start_cycle;
    if (!idle || stream_q.size() != 0) begin
      $display("sched: %s: not idle after %0d cycles", name, cycles);
      ok = 1'b0;
      return;
    end
    if (items_sent != items || adds_seen != items) begin
      $display("sched: %s: %0d items, %0d taken, %0d additions", name, items, items_sent,
               adds_seen);
      ok = 1'b0;
    end

    mismatches = 0;
    fork
      begin
        for (int i = 0; i < ENTRIES; i++) begin
          check_rd_valid <= 1'b1;
          check_rd_addr <= ADDR_W'(i);
          @(posedge clk);
        end
        check_rd_valid <= 1'b0;
      end
      begin
        for (int i = 0; i < ENTRIES; i++) begin
          int unsigned waited;
          waited = 0;
          do begin
            @(posedge clk);
            #1;
            waited++;
          end while (!rd_valid && waited < READ_LIMIT);
          if (!rd_valid) begin
            $display("sched: %s: no read data for bucket %0d after %0d cycles", name, i,
                     READ_LIMIT);
            mismatches += ENTRIES - i;
            break;
          end
          if (!same_point(rd_point, expect_bucket[i])) begin
            if (mismatches < 5) begin
              $display("sched: %s: bucket %0d is %0h, expected %0h", name, i, rd_point,
                       expect_bucket[i]);
            end
            mismatches++;
          end
        end
      end
    join
    if (mismatches != 0) begin
      $display("sched: %s: %0d of %0d buckets wrong", name, mismatches, ENTRIES);
      ok = 1'b0;
    end
    $display("sched: %s: %0d items in %0d cycles, %0d retries (%0d beside an issue), %0d stall cycles, %0d full cycles, %0d rotations",
             name, items, cycles, retries_seen, retry_with_issue, stall_cycles, full_cycles,
             rotations);
  endtask

  task automatic finish_case(input string name, input bit ok);
    if (ok) passed++;
    else failed++;
    $display("sched: %s %s", name, ok ? "passed" : "FAILED");
  endtask

  // all items into one bucket, which also fills the retry queue and stalls the stream
  task automatic case_hot_one();
    bit ok;
    longint unsigned cycles;
    int unsigned items;
    int unsigned bucket;
    items = 3 * QUEUE_DEPTH;
    bucket = $urandom_range(0, BUCKETS - 1);
    start_pass();
    for (int i = 0; i < items; i++) add_item(WINDOWS_PER_PASS - 1, bucket);
    run_pass("hot_one", 0, ok, cycles);
    if (full_cycles == 0 || stall_cycles == 0) begin
      $display("sched: hot_one: the retry queue never filled");
      ok = 1'b0;
    end
    $display("perf: one bucket takes %0d cycles an item", cycles / items);
    if (cycles > 64'(items) * (PADD_LATENCY + 8)) begin
      $display("sched: hot_one: %0d cycles for %0d items in one bucket", cycles, items);
      ok = 1'b0;
    end
    finish_case("hot_one", ok);
  endtask

  // two buckets in different windows, interleaved
  task automatic case_hot_two();
    bit ok;
    longint unsigned cycles;
    start_pass();
    for (int i = 0; i < 2 * QUEUE_DEPTH; i++) begin
      add_item(0, 3);
      add_item(WINDOWS_PER_PASS > 1 ? 1 : 0, BUCKETS - 1);
    end
    run_pass("hot_two", 20, ok, cycles);
    finish_case("hot_two", ok);
  endtask

  // A full queue of bucket A and a stream of bucket B: when A frees, its head issues and the
  // blocked B item is pushed in the same cycle.
  task automatic case_beside_issue();
    bit ok;
    longint unsigned cycles;
    start_pass();
    add_item(0, 1);
    add_item(0, 2);
    for (int i = 0; i < QUEUE_DEPTH; i++) add_item(0, 1);
    for (int i = 0; i < QUEUE_DEPTH; i++) add_item(0, 2);
    run_pass("beside_issue", 0, ok, cycles);
    if (retry_with_issue == 0) begin
      $display("sched: beside_issue: no retry push beside a retry issue");
      ok = 1'b0;
    end
    finish_case("beside_issue", ok);
  endtask

  // blocked head with an empty stream: A, B, B, A leaves B at the head while A frees first
  task automatic case_rotation();
    bit ok;
    longint unsigned cycles;
    for (int round = 0; round < 4; round++) begin
      start_pass();
      add_item(0, 1);
      add_item(0, BUCKETS - 1);
      add_item(0, BUCKETS - 1);
      add_item(0, 1);
      run_pass($sformatf("rotation_%0d", round), 0, ok, cycles);
      if (rotations == 0) begin
        $display("sched: rotation: the blocked head was never rotated");
        ok = 1'b0;
      end
      finish_case($sformatf("rotation_%0d", round), ok);
    end
  endtask

  // a few buckets shared by many items, so the queue holds several buckets and rotates
  task automatic case_few(input int unsigned buckets, input int unsigned items);
    bit ok;
    longint unsigned cycles;
    start_pass();
    for (int i = 0; i < items; i++) begin
      add_item($urandom_range(0, WINDOWS_PER_PASS - 1), $urandom_range(0, buckets - 1));
    end
    run_pass($sformatf("few_%0d", buckets), 10, ok, cycles);
    finish_case($sformatf("few_%0d", buckets), ok);
  endtask

  // random digits
  task automatic case_random(input string name, input int unsigned items,
                             input int unsigned gaps);
    bit ok;
    longint unsigned cycles;
    start_pass();
    for (int i = 0; i < items; i++) begin
      add_item($urandom_range(0, WINDOWS_PER_PASS - 1), $urandom_range(0, BUCKETS - 1));
    end
    run_pass(name, gaps, ok, cycles);
    if (gaps == 0) begin
      $display("perf: %s: %0d items in %0d cycles, %0d retries", name, items, cycles,
               retries_seen);
    end
    finish_case(name, ok);
  endtask

  // items and bucket sums from the reference model, one pass
  task automatic case_vectors(input string dir);
    bit ok;
    longint unsigned cycles;
    int unsigned items;
    $readmemh({dir, "/count.hex"}, count_mem);
    items = count_mem[0];
    $readmemh({dir, "/item_x.hex"}, item_x_mem, 0, items - 1);
    $readmemh({dir, "/item_y.hex"}, item_y_mem, 0, items - 1);
    $readmemh({dir, "/item_meta.hex"}, item_meta_mem, 0, items - 1);
    $readmemh({dir, "/bucket_x.hex"}, bucket_x_mem);
    $readmemh({dir, "/bucket_y.hex"}, bucket_y_mem);
    $readmemh({dir, "/bucket_z.hex"}, bucket_z_mem);
    start_pass();
    for (int i = 0; i < ENTRIES; i++) begin
      expect_bucket[i] = g::make(bucket_x_mem[i], bucket_y_mem[i], bucket_z_mem[i]);
    end
    for (int i = 0; i < items; i++) begin
      item_t item;
      item.x = item_x_mem[i];
      item.y = item_y_mem[i];
      item.window = item_meta_mem[i][15:0] / BUCKETS;
      item.bucket = item_meta_mem[i][15:0] % BUCKETS;
      item.negative = item_meta_mem[i][16];
      stream_q.push_back(item);
    end
    run_pass("vectors", 10, ok, cycles);
    if (items == 0 || retries_seen == 0) begin
      $display("sched: vectors: %0d items and %0d retries", items, retries_seen);
      ok = 1'b0;
    end
    finish_case("vectors", ok);
  endtask

  initial begin
    string vectors;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    check_rd_valid = 1'b0;
    check_rd_addr = '0;
    gap_percent = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    projective = $value$plusargs("vectors=%s", vectors);
    if (projective) begin
      case_vectors(vectors);
    end else begin
      case_hot_one();
      case_hot_two();
      case_beside_issue();
      case_rotation();
      case_few(3, 400);
      case_random("random", 2000, 0);
      // back-to-back passes, each started by a clear as soon as the last one is idle
      for (int pass = 0; pass < 3; pass++) case_random($sformatf("pass_%0d", pass), 600, 25);
    end

    $display("sched: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
