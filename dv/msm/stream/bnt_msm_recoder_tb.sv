module bnt_msm_recoder_tb
  import bnt_msm_pkg::*;
#(
    parameter int unsigned         FIELD_W          = 64,
    parameter logic [SCALAR_W-1:0] SCALAR_MODULUS   = 256'hfff1,
    parameter int unsigned         WINDOW_BITS      = 4,
    parameter int unsigned         WINDOWS_PER_PASS = 1
);

  localparam int unsigned MAX_ITEMS = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned failures = 0;
  int unsigned checks = 0;
  logic [63:0] rng_state = 64'h1234_5678_9abc_def1;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  logic [PASS_W-1:0] pass = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [FIELD_W-1:0] in_x = '0;
  logic [FIELD_W-1:0] in_y = '0;
  logic in_inf = 1'b0;
  logic [SCALAR_W-1:0] in_scalar = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [FIELD_W-1:0] out_x;
  logic [FIELD_W-1:0] out_y;
  logic [PASS_WINDOW_W-1:0] out_window;
  logic [WINDOW_BITS-2:0] out_bucket;
  logic out_negative;
  logic idle;

  bnt_msm_recoder #(
      .FIELD_W         (FIELD_W),
      .SCALAR_MODULUS  (SCALAR_MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS)
  ) u_recoder (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_pass    (pass),
      .i_valid   (in_valid),
      .o_ready   (in_ready),
      .i_x       (in_x),
      .i_y       (in_y),
      .i_inf     (in_inf),
      .i_scalar  (in_scalar),
      .o_valid   (out_valid),
      .i_ready   (out_ready),
      .o_x       (out_x),
      .o_y       (out_y),
      .o_window  (out_window),
      .o_bucket  (out_bucket),
      .o_negative(out_negative),
      .o_idle    (idle)
  );

  function automatic logic [31:0] random_word();
    logic [63:0] product;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    product   = rng_state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // items and the expected stream of the current pass
  int unsigned item_count;
  int unsigned pass_count;
  logic item_inf[MAX_ITEMS];
  logic [FIELD_W-1:0] item_x[MAX_ITEMS];
  logic [FIELD_W-1:0] item_y[MAX_ITEMS];
  logic [SCALAR_W-1:0] item_scalar[MAX_ITEMS];
  int unsigned expect_item[$];
  int unsigned expect_window[$];
  int unsigned expect_bucket[$];
  int unsigned expect_negative[$];
  int unsigned received = 0;
  int unsigned in_stall_pct = 0;
  int unsigned out_stall_pct = 0;
  longint unsigned first_out = 0;
  longint unsigned last_out = 0;

  // output sink, every item compared in order
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (received >= expect_item.size()) begin
        check(1'b0, $sformatf("extra output window %0d bucket %h", out_window, out_bucket));
      end else begin
        int unsigned index;
        index = expect_item[received];
        check(out_x == item_x[index] && out_y == item_y[index] &&
              int'(out_window) == expect_window[received] &&
              int'(out_bucket) == expect_bucket[received] &&
              int'(out_negative) == expect_negative[received], $sformatf(
              "output %0d: item %0d window %0d bucket %h negative %0d, expected window %0d bucket %h negative %0d",
              received, index, out_window, out_bucket, out_negative, expect_window[received],
              expect_bucket[received], expect_negative[received]));
      end
      if (received == 0) first_out = cycle;
      last_out = cycle;
      received++;
    end
    out_ready <= out_stall_pct == 0 || random_word() % 100 >= out_stall_pct;
  end

  // item source, valid held until taken; the reset case drives the inputs itself
  bit feeding = 1'b0;
  bit restart = 1'b0;
  int unsigned fed = 0;

  always @(posedge clk) begin
    if (feeding) begin
      int unsigned next;
      next = fed;
      if (in_valid && in_ready) next = fed + 1;
      if (restart) begin
        next = 0;
        restart = 1'b0;
      end
      fed <= next;
      if (!in_valid || in_ready) begin
        if (next < item_count && !(in_stall_pct != 0 && random_word() % 100 < in_stall_pct)) begin
          in_valid <= 1'b1;
          in_x <= item_x[next];
          in_y <= item_y[next];
          in_inf <= item_inf[next];
          in_scalar <= item_scalar[next];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  task automatic load_items(string dir);
    int fd;
    int code;
    fd = $fopen({dir, "/items.txt"}, "r");
    if (fd == 0) $fatal(1, "recoder: no items in %s", dir);
    code = $fscanf(fd, "%d %d", item_count, pass_count);
    for (int i = 0; i < item_count; i++) begin
      int unsigned inf;
      code = $fscanf(fd, "%d %h %h %h", inf, item_x[i], item_y[i], item_scalar[i]);
      item_inf[i] = inf[0];
    end
    $fclose(fd);
  endtask

  task automatic load_pass(string dir, int unsigned p);
    int fd;
    int code;
    int unsigned count;
    expect_item.delete();
    expect_window.delete();
    expect_bucket.delete();
    expect_negative.delete();
    fd = $fopen($sformatf("%s/pass%0d.txt", dir, p), "r");
    if (fd == 0) $fatal(1, "recoder: no pass %0d in %s", p, dir);
    code = $fscanf(fd, "%d", count);
    for (int i = 0; i < count; i++) begin
      int unsigned item;
      int unsigned window;
      int unsigned bucket;
      int unsigned negative;
      code = $fscanf(fd, "%d %d %h %d", item, window, bucket, negative);
      expect_item.push_back(item);
      expect_window.push_back(window);
      expect_bucket.push_back(bucket);
      expect_negative.push_back(negative);
    end
    $fclose(fd);
  endtask

  task automatic run_pass(int unsigned p, output longint unsigned cycles);
    longint unsigned start;
    longint unsigned limit;
    @(posedge clk);
    pass <= PASS_W'(p);
    repeat (3) @(posedge clk);
    received = 0;
    start = cycle;
    restart = 1'b1;
    feeding = 1'b1;
    while (restart || fed < item_count) @(posedge clk);
    limit = cycle + 100000;
    while (!(idle && received >= expect_item.size()) && cycle < limit) @(posedge clk);
    repeat (10) @(posedge clk);
    cycles = last_out - start;
    check(received == expect_item.size(), $sformatf(
          "pass %0d: %0d of %0d outputs", p, received, expect_item.size()));
  endtask

  initial begin
    string dir;
    longint unsigned cycles;
    int unsigned silent;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "recoder: +dir= is missing");
    load_items(dir);
    check(pass_count == msm_passes(SCALAR_MODULUS, WINDOW_BITS, WINDOWS_PER_PASS), $sformatf(
          "vectors for %0d passes, build of %0d", pass_count,
          msm_passes(SCALAR_MODULUS, WINDOW_BITS, WINDOWS_PER_PASS)));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // every pass with stalls on both sides
    in_stall_pct  = 30;
    out_stall_pct = 30;
    for (int unsigned p = 0; p < pass_count; p++) begin
      load_pass(dir, p);
      run_pass(p, cycles);
      $display("pass %0d: %0d outputs", p, received);
    end

    // pass 0 again without stalls, one output a cycle
    in_stall_pct  = 0;
    out_stall_pct = 0;
    load_pass(dir, 0);
    run_pass(0, cycles);
    // an item without a nonzero digit costs one cycle
    silent = item_count;
    foreach (expect_item[i]) if (i == 0 || expect_item[i] != expect_item[i-1]) silent--;
    $display("perf: %0d outputs in %0d cycles, %0d items without a digit", received,
             last_out - first_out + 1, silent);
    check(last_out - first_out + 1 <= received + silent + 4, "fewer than one output a cycle");

    // reset with items in flight, then the last pass
    load_pass(dir, pass_count - 1);
    out_stall_pct = 100;
    feeding = 1'b0;
    // one item offered throughout, taken again whenever the recoder has room
    in_valid <= 1'b1;
    in_x <= item_x[3];
    in_y <= item_y[3];
    in_inf <= item_inf[3];
    in_scalar <= item_scalar[3];
    repeat (6) @(posedge clk);
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    out_stall_pct = 0;
    @(posedge clk);
    check(idle && !out_valid, "recoder not empty after reset");
    run_pass(pass_count - 1, cycles);

    if (failures == 0 && checks > 0) $display("recoder test passed, %0d checks", checks);
    else $display("recoder test FAILED, %0d of %0d checks", failures, checks);
    $finish;
  end

  initial begin
    #(64'd100_000_000);
    $display("recoder test FAILED: watchdog");
    $finish;
  end

endmodule
