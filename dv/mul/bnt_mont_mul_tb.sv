module bnt_mont_mul_tb;
  import bnt_pkg::*;

  parameter int unsigned FIELD_W = 256;
  parameter logic [MUL_MAX_W-1:0] MODULUS = MUL_MAX_W'(BLS_P);
  parameter int unsigned LATENCY = MUL_LATENCY;
  // target kept apart from LATENCY so that a longer pipeline fails, and zero stops the bench
  parameter int unsigned LATENCY_TARGET = 0;

  localparam int unsigned MAX_VECTORS = 16384;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned REPORT_LIMIT = 10;

  logic                          clk;
  logic                          rst_n;
  logic                          valid_in;
  logic            [FIELD_W-1:0] a_in;
  logic            [FIELD_W-1:0] b_in;
  logic            [  TAG_W-1:0] tag_in;
  logic                          valid_out;
  logic            [FIELD_W-1:0] c_out;
  logic            [  TAG_W-1:0] tag_out;

  logic            [MUL_MAX_W-1:0] a_mem          [MAX_VECTORS];
  logic            [MUL_MAX_W-1:0] b_mem          [MAX_VECTORS];
  logic            [MUL_MAX_W-1:0] c_mem          [MAX_VECTORS];
  logic            [  GAP_W-1:0] gap_mem        [MAX_VECTORS];
  logic            [       31:0] count_mem      [          1];

  int unsigned                   vector_count;
  int unsigned                   vector_of_tag  [MAX_VECTORS];
  longint unsigned               issue_cycle    [MAX_VECTORS];
  bit                            issued         [MAX_VECTORS];
  bit                            returned       [MAX_VECTORS];
  bit                            flushed        [MAX_VECTORS];
  int unsigned                   next_tag;
  int unsigned                   pending;
  int unsigned                   passed;
  int unsigned                   failed;
  longint unsigned               cycle;
  longint unsigned               watchdog_limit;
  longint unsigned               latency;
  longint unsigned               latency_min;
  longint unsigned               latency_max;
  int unsigned                   measured;

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (TAG_W),
      .LATENCY(LATENCY)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(valid_in),
      .i_a    (a_in),
      .i_b    (b_in),
      .i_tag  (tag_in),
      .o_valid(valid_out),
      .o_c    (c_out),
      .o_tag  (tag_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(input string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("mont_mul: cycle %0d: %s", cycle, message);
  endtask

  // monitor and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      // a reset drops only the products still inside the pipe, so one that is late fails here
      for (int t = 0; t < MAX_VECTORS; t++) begin
        if (issued[t] && !returned[t] && !flushed[t]) begin
          latency = cycle - issue_cycle[t];
          if (latency > 64'(LATENCY) || latency > 64'(LATENCY_TARGET)) begin
            fail($sformatf("tag %0d not out %0d cycles after its issue, at a reset", t, latency));
          end
          flushed[t] = 1'b1;
        end
      end
      pending = 0;
    end else begin
      if (valid_in) begin
        issued[tag_in] = 1'b1;
        issue_cycle[tag_in] = cycle;
        pending++;
      end
      if (valid_out) begin
        if (tag_out >= next_tag || !issued[tag_out]) begin
          fail($sformatf("output with unknown tag %0d", tag_out));
        end else if (flushed[tag_out]) begin
          fail($sformatf("tag %0d came out after a reset", tag_out));
        end else if (returned[tag_out]) begin
          fail($sformatf("tag %0d came out twice", tag_out));
        end else begin
          returned[tag_out] = 1'b1;
          pending--;
          latency = cycle - issue_cycle[tag_out];
          if (measured == 0 || latency < latency_min) latency_min = latency;
          if (measured == 0 || latency > latency_max) latency_max = latency;
          measured++;
          if (latency > 64'(LATENCY_TARGET)) begin
            fail($sformatf(
                 "tag %0d took %0d cycles, above the target of at most %0d",
                 tag_out,
                 latency,
                 LATENCY_TARGET
                 ));
          end else if (latency != 64'(LATENCY)) begin
            fail($sformatf("tag %0d took %0d cycles, LATENCY is %0d", tag_out, latency, LATENCY));
          end else if (c_out !== c_mem[vector_of_tag[tag_out]][FIELD_W-1:0]) begin
            fail($sformatf(
                 "vector %0d: a %0h b %0h gave %0h, expected %0h",
                 vector_of_tag[tag_out],
                 a_mem[vector_of_tag[tag_out]],
                 b_mem[vector_of_tag[tag_out]],
                 c_out,
                 c_mem[vector_of_tag[tag_out]]
                 ));
          end else begin
            passed++;
          end
        end
      end
    end
    cycle++;
    if (cycle > watchdog_limit) begin
      $display("mont_mul: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "mont_mul: watchdog at cycle %0d with %0d results outstanding", cycle, pending);
    end
  end

  task automatic idle();
    valid_in <= 1'b0;
    a_in     <= 'x;
    b_in     <= 'x;
    tag_in   <= 'x;
    @(posedge clk);
  endtask

  task automatic issue(input int unsigned vector);
    vector_of_tag[next_tag] = vector;
    valid_in <= 1'b1;
    a_in     <= a_mem[vector][FIELD_W-1:0];
    b_in     <= b_mem[vector][FIELD_W-1:0];
    tag_in   <= TAG_W'(next_tag);
    next_tag++;
    @(posedge clk);
  endtask

  task automatic reset(input int unsigned cycles);
    rst_n <= 1'b0;
    valid_in <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain();
    do idle(); while (pending != 0);
    repeat (LATENCY + 2) idle();
  endtask

  initial begin
    string dir;

    cycle = 0;
    measured = 0;
    latency_min = 0;
    latency_max = 0;
    passed = 0;
    failed = 0;
    next_tag = 0;
    pending = 0;
    watchdog_limit = 1000;
    valid_in = 1'b0;
    rst_n = 1'b0;

    if (LATENCY_TARGET == 0) $fatal(1, "mont_mul: the latency target LATENCY_TARGET is not set");
    if (!$value$plusargs("VECTORS=%s", dir)) $fatal(1, "mont_mul: +VECTORS=<folder> is missing");
    $readmemh({dir, "/count.hex"}, count_mem);
    vector_count = count_mem[0];
    if (vector_count == 0 || vector_count + 4 * LATENCY > MAX_VECTORS) begin
      $fatal(1, "mont_mul: %0d vectors in %s", vector_count, dir);
    end
    $readmemh({dir, "/a.hex"}, a_mem, 0, vector_count - 1);
    $readmemh({dir, "/b.hex"}, b_mem, 0, vector_count - 1);
    $readmemh({dir, "/c.hex"}, c_mem, 0, vector_count - 1);
    $readmemh({dir, "/gap.hex"}, gap_mem, 0, vector_count - 1);
    watchdog_limit = 64'(vector_count) * 16 + 1000;

    reset(RESET_CYCLES);

    // every vector with its own bubbles
    for (int unsigned v = 0; v < vector_count; v++) begin
      repeat (int'(gap_mem[v])) idle();
      issue(v);
    end
    drain();

    // reset with a full pipe, then issue in the first cycle out of reset
    for (int unsigned v = 0; v < 2 * LATENCY; v++) issue(v);
    reset(RESET_CYCLES);
    for (int unsigned v = 0; v < LATENCY; v++) issue(vector_count - 1 - v);
    drain();

    for (int unsigned t = 0; t < next_tag; t++) begin
      if (!flushed[t] && !returned[t]) fail($sformatf("tag %0d never came out", t));
    end

    $display("mont_mul: latency %0d to %0d cycles over %0d products, target at most %0d",
             latency_min, latency_max, measured, LATENCY_TARGET);
    $display("mont_mul: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "mont_mul: %0d failures", failed);
    $finish;
  end

endmodule
