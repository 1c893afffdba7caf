module tb_msm_reduce;
  import bnt_msm_pkg::*;
  import tb_msm_group_pkg::*;

  parameter int unsigned FIELD_W = 64;
  parameter logic [383:0] MODULUS = 384'h3fffffffffffffc7;
  parameter logic [255:0] SCALAR_MODULUS = 256'hfff1;
  parameter int unsigned WINDOW_BITS = 4;
  parameter int unsigned WINDOWS_PER_PASS = 4;
  parameter int unsigned REDUCE_SEGMENTS = 8;
  parameter bit PRIORITY_T_FIRST = 1'b0;
  parameter bit PRIORITY_FIXED = 1'b0;
  parameter int unsigned CURVE_B = 2;

  localparam int unsigned POINT_W = 3 * FIELD_W;
  localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1;
  localparam int unsigned ADDR_W = PASS_WINDOW_W + BUCKET_INDEX_W;
  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned M = 1 << BUCKET_INDEX_W;
  localparam int unsigned WINDOWS = msm_windows(SCALAR_MODULUS, WINDOW_BITS);
  localparam int unsigned PASSES = (WINDOWS + K - 1) / K;
  localparam int unsigned RESET_CYCLES = 5;
  // watchdogs, well above the schedule of a pass and of the combination
  localparam int unsigned L = M / REDUCE_SEGMENTS;
  localparam longint unsigned PASS_LIMIT = 64'(4 * K * M + 2 * (L + REDUCE_SEGMENTS + 24) *
                                               (PADD_LATENCY + 8));
  localparam longint unsigned COMBINE_LIMIT = 64'(WINDOWS * (WINDOW_BITS + 2) * (PADD_LATENCY + 8));

  localparam int unsigned EVENT_REDUCE_DONE = 0;
  localparam int unsigned EVENT_COMBINE_DONE = 1;
  localparam int unsigned EVENT_IDLE = 2;

  typedef group#(FIELD_W, MODULUS) g;

  logic clk;
  logic rst_n;

  logic reduce_start;
  logic [PASS_W-1:0] pass;
  logic reduce_done;
  logic combine_start;
  logic combine_done;
  logic [POINT_W-1:0] result;
  logic abort;
  logic idle;

  logic clear;
  logic rd_valid;
  logic [ADDR_W-1:0] rd_addr;
  logic out_valid;
  logic [POINT_W-1:0] out_point;
  logic wr_valid;
  logic [ADDR_W-1:0] wr_addr;
  logic [POINT_W-1:0] wr_point;

  logic add_valid;
  logic [POINT_W-1:0] add_p1;
  logic [POINT_W-1:0] add_p2;
  padd_tag_t add_tag;
  logic sum_valid;
  logic [POINT_W-1:0] sum;
  padd_tag_t sum_tag;

  bnt_msm_reduce #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .SCALAR_MODULUS  (SCALAR_MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST),
      .PRIORITY_FIXED  (PRIORITY_FIXED)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reduce_start (reduce_start),
      .i_pass         (pass),
      .o_reduce_done  (reduce_done),
      .i_combine_start(combine_start),
      .o_combine_done (combine_done),
      .o_result       (result),
      .i_abort        (abort),
      .o_idle         (idle),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_valid     (out_valid),
      .i_rd_point     (out_point),
      .o_add_valid    (add_valid),
      .o_add_p1       (add_p1),
      .o_add_p2       (add_p2),
      .o_add_tag      (add_tag),
      .i_sum_valid    (sum_valid),
      .i_sum          (sum),
      .i_sum_tag      (sum_tag)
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
      .i_rd_valid(rd_valid),
      .i_rd_addr (rd_addr),
      .o_rd_valid(out_valid),
      .o_rd_point(out_point),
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
      .i_valid(add_valid),
      .i_p1   (add_p1),
      .i_p2   (add_p2),
      .i_tag  (add_tag),
      .o_valid(sum_valid),
      .o_sum  (sum),
      .o_tag  (sum_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [POINT_W-1:0] bucket[K][M];
  logic [POINT_W-1:0] expect_window[WINDOWS];
  logic [POINT_W-1:0] expect_result;

  // vectors of the reference model, compared projectively
  bit projective;
  logic [FIELD_W-1:0] bucket_x_mem[PASSES*K*M];
  logic [FIELD_W-1:0] bucket_y_mem[PASSES*K*M];
  logic [FIELD_W-1:0] bucket_z_mem[PASSES*K*M];
  logic [FIELD_W-1:0] window_x_mem[WINDOWS];
  logic [FIELD_W-1:0] window_y_mem[WINDOWS];
  logic [FIELD_W-1:0] window_z_mem[WINDOWS];
  logic [FIELD_W-1:0] result_x_mem[1];
  logic [FIELD_W-1:0] result_y_mem[1];
  logic [FIELD_W-1:0] result_z_mem[1];
  logic [POINT_W-1:0] got_window[WINDOWS];
  int unsigned written[WINDOWS];
  longint unsigned cycle;
  int unsigned adds;
  int unsigned passed;
  int unsigned failed;
  string mode;

  int unsigned dones;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && add_valid) adds++;
    if (rst_n && (reduce_done || combine_done)) dones++;
  end

  // window results as the window RAM takes them
  always @(posedge clk) begin
    if (rst_n && u_dut.u_windows.i_we) begin
      got_window[u_dut.u_windows.i_waddr] = u_dut.u_windows.i_wdata;
      written[u_dut.u_windows.i_waddr]++;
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

  task automatic load_vectors(input string dir);
    $readmemh({dir, "/bucket_x.hex"}, bucket_x_mem);
    $readmemh({dir, "/bucket_y.hex"}, bucket_y_mem);
    $readmemh({dir, "/bucket_z.hex"}, bucket_z_mem);
    $readmemh({dir, "/window_x.hex"}, window_x_mem);
    $readmemh({dir, "/window_y.hex"}, window_y_mem);
    $readmemh({dir, "/window_z.hex"}, window_z_mem);
    $readmemh({dir, "/result_x.hex"}, result_x_mem);
    $readmemh({dir, "/result_y.hex"}, result_y_mem);
    $readmemh({dir, "/result_z.hex"}, result_z_mem);
    for (int w = 0; w < WINDOWS; w++) begin
      expect_window[w] = g::make(window_x_mem[w], window_y_mem[w], window_z_mem[w]);
    end
    expect_result = g::make(result_x_mem[0], result_y_mem[0], result_z_mem[0]);
  endtask

  function automatic logic [POINT_W-1:0] window_sum(input int unsigned window);
    logic [POINT_W-1:0] total;
    total = g::identity();
    for (int j = 1; j <= M; j++) total = g::add(total, g::scale(FIELD_W'(j), bucket[window][j-1]));
    return total;
  endfunction

  // bucket contents of a pass: one point everywhere, or random points and some empty buckets
  task automatic fill_buckets(input int unsigned pass_index);
    logic [POINT_W-1:0] point;
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    point = g::random_point();
    for (int k = 0; k < K; k++) begin
      for (int j = 0; j < M; j++) begin
        if (projective) begin
          bucket[k][j] = g::make(bucket_x_mem[(pass_index*K+k)*M+j],
                                 bucket_y_mem[(pass_index*K+k)*M+j],
                                 bucket_z_mem[(pass_index*K+k)*M+j]);
        end else if (mode == "one") bucket[k][j] = point;
        else if ($urandom_range(0, 4) == 0) bucket[k][j] = g::identity();
        else bucket[k][j] = g::random_point();
        // an empty bucket is left unwritten so that the RAM's empty bitmap supplies it
        if (projective ? g::z_of(bucket[k][j]) != '0 :
            mode == "one" || bucket[k][j] != g::identity() || $urandom_range(0, 1) == 0) begin
          wr_valid <= 1'b1;
          wr_addr <= ADDR_W'(k * M + j);
          wr_point <= bucket[k][j];
          @(posedge clk);
        end
      end
    end
    wr_valid <= 1'b0;
    for (int k = 0; k < K; k++) begin
      if (!projective && pass_index * K + k < WINDOWS) begin
        expect_window[pass_index*K+k] = window_sum(k);
      end
    end
  endtask

  function automatic logic event_seen(input int unsigned which);
    case (which)
      EVENT_REDUCE_DONE: return reduce_done;
      EVENT_COMBINE_DONE: return combine_done;
      default: return idle;
    endcase
  endfunction

  task automatic wait_for(input int unsigned which, input longint unsigned limit,
                          input string what, output bit ok, output longint unsigned cycles);
    longint unsigned start_cycle;
    start_cycle = cycle;
    do @(posedge clk); while (!event_seen(which) && cycle - start_cycle < limit);
    cycles = cycle - start_cycle;
    ok = event_seen(which);
    if (!ok) $display("reduce: %s not done within %0d cycles", what, limit);
  endtask

  task automatic run_pass(input int unsigned pass_index);
    bit ok;
    longint unsigned cycles;
    int unsigned adds_before;
    fill_buckets(pass_index);
    for (int w = 0; w < WINDOWS; w++) written[w] = 0;
    adds_before = adds;
    @(posedge clk);
    reduce_start <= 1'b1;
    pass <= PASS_W'(pass_index);
    @(posedge clk);
    reduce_start <= 1'b0;
    wait_for(EVENT_REDUCE_DONE, PASS_LIMIT, $sformatf("pass %0d", pass_index), ok, cycles);
    for (int w = 0; w < WINDOWS; w++) begin
      if (w / K == pass_index) begin
        if (written[w] != 1 || !same_point(got_window[w], expect_window[w])) begin
          $display("reduce: pass %0d window %0d written %0d times, %0h, expected %0h", pass_index,
                   w, written[w], got_window[w], expect_window[w]);
          ok = 1'b0;
        end
      end else if (written[w] != 0) begin
        $display("reduce: pass %0d wrote window %0d", pass_index, w);
        ok = 1'b0;
      end
    end
    $display("perf: pass %0d: %0d windows reduced in %0d cycles with %0d additions", pass_index,
             pass_index * K + K <= WINDOWS ? K : WINDOWS - pass_index * K, cycles,
             adds - adds_before);
    if (ok) passed++;
    else failed++;
    $display("reduce: pass %0d %s", pass_index, ok ? "passed" : "FAILED");
  endtask

  // an abort in mid-pass, after which the reducer must drain to idle
  task automatic run_abort();
    bit ok;
    longint unsigned cycles;
    int unsigned dones_before;
    fill_buckets(0);
    @(posedge clk);
    reduce_start <= 1'b1;
    pass <= '0;
    @(posedge clk);
    reduce_start <= 1'b0;
    repeat ($urandom_range(50, 2 * K * M)) @(posedge clk);
    dones_before = dones;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    wait_for(EVENT_IDLE, 64'(PADD_LATENCY + 16), "abort drain", ok, cycles);
    repeat (PADD_LATENCY + 8) begin
      @(posedge clk);
      if (add_valid) ok = 1'b0;
    end
    if (dones != dones_before) ok = 1'b0;
    if (ok) passed++;
    else failed++;
    $display("reduce: abort idle after %0d cycles, %s", cycles, ok ? "passed" : "FAILED");
  endtask

  // A combination aborted before its end must not report done, also when the abort comes after
  // its last addition has entered the adder.
  task automatic run_combine_abort(input bit after_last);
    bit ok;
    bit late_add;
    longint unsigned cycles;
    int unsigned adds_before;
    int unsigned dones_before;
    adds_before = adds;
    @(posedge clk);
    combine_start <= 1'b1;
    @(posedge clk);
    combine_start <= 1'b0;
    if (after_last) begin
      while (adds - adds_before < (WINDOWS - 1) * (WINDOW_BITS + 1) + 1) @(posedge clk);
    end else begin
      repeat ($urandom_range(10, (WINDOWS - 1) * (WINDOW_BITS + 1) * (PADD_LATENCY + 4)))
        @(posedge clk);
    end
    dones_before = dones;
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    wait_for(EVENT_IDLE, 64'(PADD_LATENCY + 16), "combination abort drain", ok, cycles);
    late_add = 1'b0;
    repeat (PADD_LATENCY + 8) begin
      @(posedge clk);
      if (add_valid) late_add = 1'b1;
    end
    if (late_add || dones != dones_before) ok = 1'b0;
    if (ok) passed++;
    else failed++;
    $display("reduce: combination abort%s idle after %0d cycles, %s",
             after_last ? " after the last addition" : "", cycles, ok ? "passed" : "FAILED");
  endtask

  task automatic run_combine();
    bit ok;
    longint unsigned cycles;
    logic [POINT_W-1:0] expected;
    logic [FIELD_W-1:0] weight;
    expected = g::identity();
    weight = FIELD_W'(1);
    for (int w = 0; w < WINDOWS; w++) begin
      expected = g::add(expected, g::scale(weight, expect_window[w]));
      for (int i = 0; i < WINDOW_BITS; i++) weight = g::add_mod(weight, weight);
    end
    if (projective) expected = expect_result;
    @(posedge clk);
    combine_start <= 1'b1;
    @(posedge clk);
    combine_start <= 1'b0;
    wait_for(EVENT_COMBINE_DONE, COMBINE_LIMIT, "combination", ok, cycles);
    if (ok && !same_point(result, expected)) begin
      $display("reduce: combination %0h, expected %0h", result, expected);
      ok = 1'b0;
    end
    $display("perf: combination of %0d windows in %0d cycles", WINDOWS, cycles);
    if (ok) passed++;
    else failed++;
    $display("reduce: combination %s", ok ? "passed" : "FAILED");
  endtask

  initial begin
    string vectors;
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    projective = $value$plusargs("vectors=%s", vectors);
    if (projective) begin
      mode = "model";
      load_vectors(vectors);
    end
    cycle = 0;
    adds = 0;
    dones = 0;
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    reduce_start = 1'b0;
    combine_start = 1'b0;
    abort = 1'b0;
    pass = '0;
    clear = 1'b0;
    wr_valid = 1'b0;
    wr_addr = '0;
    wr_point = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("reduce: c %0d, K %0d, S %0d, %0d windows in %0d passes, %s buckets%s%s",
             WINDOW_BITS, K, REDUCE_SEGMENTS, WINDOWS, PASSES, mode,
             PRIORITY_T_FIRST ? ", T additions first" : "",
             PRIORITY_FIXED ? ", lowest chain first" : "");
    if ($test$plusargs("abort")) run_abort();
    for (int p = 0; p < PASSES; p++) run_pass(p);
    if ($test$plusargs("abort")) begin
      run_combine_abort(1'b0);
      run_combine_abort(1'b1);
    end
    run_combine();

    $display("reduce: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
