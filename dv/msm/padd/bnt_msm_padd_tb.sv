module bnt_msm_padd_tb;
  import bnt_msm_pkg::*;

  parameter int unsigned FIELD_W = MSM_MAX_W;
  parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q;
  parameter int unsigned CURVE_B = BLS_CURVE_B;
  // target kept apart from PADD_LATENCY so that a longer adder fails, and zero stops the bench
  parameter int unsigned LATENCY_TARGET = 0;

  localparam int unsigned POINT_W = 3 * FIELD_W;
  localparam int unsigned PRODUCT_W = 2 * FIELD_W;
  localparam int unsigned MAX_VECTORS = 8192;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned SOURCES = 2;
  localparam int unsigned FLUSH_BURST = PADD_LATENCY + PADD_LATENCY / 2;

  localparam logic [FIELD_W-1:0] Q = MODULUS[FIELD_W-1:0];

  typedef struct {
    longint unsigned cycle;
    int unsigned     vector;
    padd_tag_t       tag;
  } issue_t;

  logic                          clk;
  logic                          rst_n;
  logic                          valid_in;
  logic            [POINT_W-1:0] p1_in;
  logic            [POINT_W-1:0] p2_in;
  padd_tag_t                     tag_in;
  int unsigned                   vector_in;
  logic                          valid_out;
  logic            [POINT_W-1:0] sum_out;
  padd_tag_t                     tag_out;

  logic            [POINT_W-1:0] p1_mem         [MAX_VECTORS];
  logic            [POINT_W-1:0] p2_mem         [MAX_VECTORS];
  logic            [POINT_W-1:0] sum_mem        [MAX_VECTORS];
  logic            [  GAP_W-1:0] gap_mem        [MAX_VECTORS];
  logic            [        7:0] source_mem     [MAX_VECTORS];
  logic            [       31:0] count_mem      [          1];

  int unsigned                   vector_count;
  issue_t                        in_flight      [          $];
  int unsigned                   passed;
  int unsigned                   failed;
  int unsigned                   flushed;
  int unsigned                   passed_by      [    SOURCES];
  int unsigned                   back_to_back;
  longint unsigned               cycle;
  longint unsigned               watchdog_limit;
  longint unsigned               latency;
  longint unsigned               latency_min;
  longint unsigned               latency_max;
  int unsigned                   measured;
  bit                            issued_last;

  bnt_msm_padd #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .CURVE_B(CURVE_B)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid_in),
      .i_p1   (p1_in),
      .i_p2   (p2_in),
      .i_tag  (tag_in),
      .o_valid(valid_out),
      .o_sum  (sum_out),
      .o_tag  (tag_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("msm_padd: cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [FIELD_W-1:0] coordinate(input logic [POINT_W-1:0] point,
                                                    input int unsigned index);
    return point[index*FIELD_W+:FIELD_W];
  endfunction

  function automatic logic [FIELD_W-1:0] mul_mod(input logic [FIELD_W-1:0] a,
                                                 input logic [FIELD_W-1:0] b);
    logic [PRODUCT_W-1:0] product;
    product = PRODUCT_W'(a) * PRODUCT_W'(b);
    return FIELD_W'(product % PRODUCT_W'(Q));
  endfunction

  // two triples name the same projective point when every 2x2 minor vanishes and neither is zero
  function automatic bit same_point(input logic [POINT_W-1:0] a, input logic [POINT_W-1:0] b);
    logic [FIELD_W-1:0] ax, ay, az, bx, by, bz;
    ax = coordinate(a, 0);
    ay = coordinate(a, 1);
    az = coordinate(a, 2);
    bx = coordinate(b, 0);
    by = coordinate(b, 1);
    bz = coordinate(b, 2);
    if (a == '0 || b == '0) return 1'b0;
    return mul_mod(
        ax, by
    ) == mul_mod(
        bx, ay
    ) && mul_mod(
        ax, bz
    ) == mul_mod(
        bx, az
    ) && mul_mod(
        ay, bz
    ) == mul_mod(
        by, az
    );
  endfunction

  function automatic bit canonical(input logic [POINT_W-1:0] point);
    return coordinate(point, 0) < Q && coordinate(point, 1) < Q && coordinate(point, 2) < Q;
  endfunction

  // monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      // a reset drops only the sums still inside the adder, so one that is late fails here
      foreach (in_flight[i]) begin
        latency = cycle - in_flight[i].cycle;
        if (latency > 64'(PADD_LATENCY) || latency > 64'(LATENCY_TARGET)) begin
          fail($sformatf(
               "vector %0d not out %0d cycles after its issue, at a reset",
               in_flight[i].vector,
               latency
               ));
        end
      end
      flushed += in_flight.size();
      in_flight.delete();
    end else begin
      if (valid_out) begin
        if (in_flight.size() == 0) begin
          fail("o_valid with no addition in flight");
        end else begin
          issue_t expected;
          int unsigned vector;
          expected = in_flight.pop_front();
          vector   = expected.vector;
          latency  = cycle - expected.cycle;
          if (measured == 0 || latency < latency_min) latency_min = latency;
          if (measured == 0 || latency > latency_max) latency_max = latency;
          measured++;
          if (latency > 64'(LATENCY_TARGET)) begin
            fail($sformatf(
                 "vector %0d took %0d cycles, above the target of at most %0d",
                 vector,
                 latency,
                 LATENCY_TARGET
                 ));
          end else if (latency != 64'(PADD_LATENCY)) begin
            fail($sformatf(
                 "vector %0d took %0d cycles, PADD_LATENCY is %0d", vector, latency, PADD_LATENCY));
          end else if (tag_out !== expected.tag) begin
            fail($sformatf("vector %0d: tag %0h, expected %0h", vector, tag_out, expected.tag));
          end else if ($isunknown(sum_out) || !canonical(sum_out)) begin
            fail($sformatf("vector %0d: sum %0h is not canonical", vector, sum_out));
          end else if (!same_point(sum_out, sum_mem[vector])) begin
            fail($sformatf(
                 "vector %0d: p1 %0h p2 %0h gave %0h, expected %0h",
                 vector,
                 p1_mem[vector],
                 p2_mem[vector],
                 sum_out,
                 sum_mem[vector]
                 ));
          end else begin
            passed++;
            passed_by[int'(source_mem[vector])]++;
          end
        end
      end
      if (valid_in) begin
        in_flight.push_back('{cycle: cycle, vector: vector_in, tag: tag_in});
      end
    end
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("msm_padd: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "msm_padd: watchdog at cycle %0d with %0d additions in flight", cycle,
             in_flight.size());
    end
  end

  task automatic idle();
    valid_in <= 1'b0;
    p1_in    <= 'x;
    p2_in    <= 'x;
    tag_in   <= 'x;
    issued_last = 1'b0;
    @(posedge clk);
  endtask

  task automatic issue(input int unsigned vector);
    if (issued_last) back_to_back++;
    valid_in <= 1'b1;
    vector_in <= vector;
    p1_in    <= p1_mem[vector];
    p2_in    <= p2_mem[vector];
    tag_in   <= PADD_TAG_W'($urandom());
    issued_last = 1'b1;
    @(posedge clk);
  endtask

  task automatic reset(input int unsigned cycles);
    rst_n <= 1'b0;
    valid_in <= 1'b0;
    issued_last = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain();
    do idle(); while (in_flight.size() != 0);
    repeat (PADD_LATENCY + 2) idle();
  endtask

  initial begin
    string dir;

    cycle = 0;
    latency_min = 0;
    latency_max = 0;
    measured = 0;
    passed = 0;
    failed = 0;
    flushed = 0;
    back_to_back = 0;
    passed_by = '{default: 0};
    issued_last = 1'b0;
    watchdog_limit = 1000;
    valid_in = 1'b0;
    rst_n = 1'b0;

    if (LATENCY_TARGET == 0) $fatal(1, "msm_padd: the latency target LATENCY_TARGET is not set");
    if (!$value$plusargs("VECTORS=%s", dir)) $fatal(1, "msm_padd: +VECTORS=<folder> is missing");
    $readmemh({dir, "/count.hex"}, count_mem);
    vector_count = count_mem[0];
    if (vector_count < FLUSH_BURST || vector_count > MAX_VECTORS) begin
      $fatal(1, "msm_padd: %0d vectors in %s", vector_count, dir);
    end
    $readmemh({dir, "/p1.hex"}, p1_mem, 0, vector_count - 1);
    $readmemh({dir, "/p2.hex"}, p2_mem, 0, vector_count - 1);
    $readmemh({dir, "/sum.hex"}, sum_mem, 0, vector_count - 1);
    $readmemh({dir, "/gap.hex"}, gap_mem, 0, vector_count - 1);
    $readmemh({dir, "/source.hex"}, source_mem, 0, vector_count - 1);
    for (int unsigned v = 0; v < vector_count; v++) begin
      if (int'(source_mem[v]) >= SOURCES)
        $fatal(1, "msm_padd: vector %0d has source %0d", v, source_mem[v]);
    end
    watchdog_limit = 64'(vector_count) * 300 + 10000;

    reset(RESET_CYCLES);

    // every vector with its own gap, zero for back-to-back runs
    for (int unsigned v = 0; v < vector_count; v++) begin
      repeat (int'(gap_mem[v])) idle();
      issue(v);
    end
    drain();

    // reset with sums leaving and more in flight, then issue in the first cycle out of reset
    for (int unsigned v = 0; v < FLUSH_BURST; v++) issue(v);
    reset(RESET_CYCLES);
    for (int unsigned v = 0; v < PADD_LATENCY; v++) issue(vector_count - 1 - v);
    drain();

    if (measured == 0) fail("no sum came out, so no latency was measured");

    $display("msm_padd: latency %0d to %0d cycles over %0d sums, target at most %0d", latency_min,
             latency_max, measured, LATENCY_TARGET);
    $display("msm_padd: %0d issued back to back, %0d flushed by reset", back_to_back, flushed);
    $display("msm_padd: %0d against the model, %0d against py_ecc", passed_by[0], passed_by[1]);
    $display("msm_padd: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "msm_padd: %0d failures", failed);
    $finish;
  end

endmodule
