module bnt_msm_sched_formal_tb
  import bnt_msm_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned CYCLES = 20000,
    parameter bit ZERO_CLASS = 1'b0
);

  localparam int unsigned FIELD_W = 4;
  localparam int unsigned ADDR_W = 3;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PHASE_CYCLES = 400;

  logic clk = 1'b0;
  logic valid;
  logic [FIELD_W-1:0] x;
  logic [FIELD_W-1:0] y;
  logic [1:0] window;
  logic bucket;
  logic negative;
  logic [3*FIELD_W-1:0] rd_point;
  logic return_valid;
  logic [ADDR_W-1:0] return_addr;
  logic other;
  logic [1:0] other_kind;
  logic [PADD_TARGET_W-1:0] other_target;
  logic [3*FIELD_W-1:0] sum;
  logic [FIELD_W-1:0] class_x;
  logic [FIELD_W-1:0] class_y;
  logic [ADDR_W-1:0] class_addr;
  logic watch;
  logic rst_n;
  logic env_window;
  logic env_return;
  logic ok_bucket;
  logic ok_once;
  logic ok_wait;
  logic ok_state;
  int unsigned valid_percent;
  int unsigned items;
  int unsigned class_issues;
  int unsigned tracked;
  int unsigned full_cycles;
  int unsigned track_wait_max;
  int unsigned stream_wait_max;
  int unsigned idle_cycles;

  always #5 clk = !clk;

  bnt_msm_sched_formal #(
      .FIELD_W     (FIELD_W),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .RESET_CYCLES(3)
  ) u_harness (
      .i_clk         (clk),
      .i_valid       (valid),
      .i_x           (x),
      .i_y           (y),
      .i_window      (window),
      .i_bucket      (bucket),
      .i_negative    (negative),
      .i_rd_point    (rd_point),
      .i_return      (return_valid),
      .i_return_addr (return_addr),
      .i_other       (other),
      .i_other_kind  (other_kind),
      .i_other_target(other_target),
      .i_sum         (sum),
      .i_class_x     (class_x),
      .i_class_y     (class_y),
      .i_class_addr  (class_addr),
      .i_watch       (watch),
      .o_rst_n       (rst_n),
      .o_env_window  (env_window),
      .o_env_return  (env_return),
      .o_ok_bucket   (ok_bucket),
      .o_ok_once     (ok_once),
      .o_ok_wait     (ok_wait),
      .o_ok_state    (ok_state)
  );

  // the adder as a delay line of PADD_LATENCY, as the scheduler's own assertions require
  logic [PADD_LATENCY-1:0] sent_valid;
  logic [ADDR_W-1:0] sent_addr[PADD_LATENCY];

  // whether the offered item was taken at the last edge
  logic taken;

  always @(posedge clk) taken <= valid && u_harness.ready;

  always @(posedge clk) begin
    sent_valid   <= {sent_valid[PADD_LATENCY-2:0], u_harness.add_valid && rst_n};
    sent_addr[0] <= ADDR_W'(u_harness.add_tag.target);
    for (int stage = 1; stage < PADD_LATENCY; stage++) sent_addr[stage] <= sent_addr[stage-1];
  end

  initial begin
    class_x = FIELD_W'($urandom);
    // a class of y = 0 takes in the negative digits whose y must stay 0
    class_y = ZERO_CLASS ? '0 : FIELD_W'($urandom_range(12, 1));
    class_addr = ADDR_W'($urandom_range(ENTRIES - 1, 0));
    valid = 1'b0;
    x = '0;
    y = '0;
    window = '0;
    bucket = 1'b0;
    negative = 1'b0;
    rd_point = '0;
    return_valid = 1'b0;
    return_addr = '0;
    other = 1'b0;
    other_kind = '0;
    other_target = '0;
    sum = '0;
    watch = 1'b0;
    sent_valid = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        // some phases offer nothing, so that the scheduler drains and reports idle
        valid_percent = ($urandom_range(3, 0) == 0) ? 0 : $urandom_range(100, 10);
      end
      @(negedge clk);
      // an offered item stays until taken, as the recoder keeps it
      if (!valid || taken) begin
        valid = ($urandom_range(99, 0) < valid_percent);
        window = 2'($urandom_range(1, 0));
        bucket = 1'($urandom);
        negative = 1'($urandom);
        x = FIELD_W'($urandom);
        y = FIELD_W'($urandom_range(12, 0));
        if ($urandom_range(3, 0) == 0) begin
          {window, bucket} = class_addr;
          x = class_x;
          negative = 1'($urandom);
          y = (negative && class_y != '0) ? 4'd13 - class_y : class_y;
        end
      end
      rd_point = 12'($urandom);
      sum = 12'($urandom);
      return_valid = sent_valid[PADD_LATENCY-1];
      return_addr = sent_addr[PADD_LATENCY-1];
      other = !return_valid && $urandom_range(9, 0) == 0;
      other_kind = 2'($urandom);
      other_target = PADD_TARGET_W'($urandom);
      watch = 1'($urandom);
    end
    @(negedge clk);
    if (class_issues == 0 || tracked == 0 || full_cycles == 0 || idle_cycles == 0) begin
      $error("sched: no class item or watched entry issued, or never full or idle");
    end
    $display(
        "sched: %0d items, %0d of the class issued, %0d watched entries issued, %0d cycles full, %0d idle, longest waits %0d in the queue and %0d at the input",
        items, class_issues, tracked, full_cycles, idle_cycles, track_wait_max, stream_wait_max);
    $finish;
  end

  initial begin
    items = 0;
    class_issues = 0;
    tracked = 0;
    full_cycles = 0;
    track_wait_max = 0;
    stream_wait_max = 0;
    idle_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.accept) items <= items + 1;
      if (u_harness.add_valid && u_harness.out_class) class_issues <= class_issues + 1;
      if (u_harness.track_issue) tracked <= tracked + 1;
      if (u_harness.u_dut.queue_full) full_cycles <= full_cycles + 1;
      if (u_harness.idle) idle_cycles <= idle_cycles + 1;
      if (u_harness.track_wait_r > track_wait_max) track_wait_max <= u_harness.track_wait_r;
      if (u_harness.stream_wait_r > stream_wait_max) stream_wait_max <= u_harness.stream_wait_r;
      if (!(env_window && env_return)) $error("sched: testbench broke a rule of the environment");
      if (!(ok_bucket && ok_once && ok_wait && ok_state)) $error("sched: harness flag low");
    end
  end

endmodule
