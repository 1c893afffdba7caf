module tb_lane
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
);

  localparam int unsigned TAG_W = 16;
  localparam int unsigned MAX_VECTORS = 1 << TAG_W;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic in_valid;
  lane_mode_e in_mode;
  logic [FIELD_W-1:0] in_a;
  logic [FIELD_W-1:0] in_b;
  logic [FIELD_W-1:0] in_w;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic [FIELD_W-1:0] out_a;
  logic [FIELD_W-1:0] out_b;
  logic [TAG_W-1:0] out_tag;

  bnt_lane #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (TAG_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_mode (in_mode),
      .i_a    (in_a),
      .i_b    (in_b),
      .i_w    (in_w),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .o_a    (out_a),
      .o_b    (out_b),
      .o_tag  (out_tag)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // vectors
  lane_mode_e vector_mode[$];
  logic [FIELD_W-1:0] vector_a[$];
  logic [FIELD_W-1:0] vector_b[$];
  logic [FIELD_W-1:0] vector_w[$];
  logic [FIELD_W-1:0] expect_a[$];
  logic [FIELD_W-1:0] expect_b[$];

  task automatic load_vectors(input string path);
    int file;
    int mode;
    logic [FIELD_W-1:0] a;
    logic [FIELD_W-1:0] b;
    logic [FIELD_W-1:0] w;
    logic [FIELD_W-1:0] result_a;
    logic [FIELD_W-1:0] result_b;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%d %h %h %h %h %h", mode, a, b, w, result_a, result_b
    ) == 6) begin
      vector_mode.push_back(lane_mode_e'(mode));
      vector_a.push_back(a);
      vector_b.push_back(b);
      vector_w.push_back(w);
      expect_a.push_back(result_a);
      expect_b.push_back(result_b);
    end
    $fclose(file);
  endtask

  // scoreboard
  longint cycle;
  longint issue_cycle[MAX_VECTORS];
  int checked;
  int errors;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked <= 0;
      errors  <= 0;
    end
    if (rst_n && in_valid) issue_cycle[in_tag] <= cycle;
    if (rst_n && out_valid) begin
      checked <= checked + 1;
      if (cycle - issue_cycle[out_tag] != longint'(LANE_LATENCY)) begin
        errors <= errors + 1;
        $error("vector %0d returned after %0d cycles", out_tag, cycle - issue_cycle[out_tag]);
      end
      if (out_a !== expect_a[out_tag] || out_b !== expect_b[out_tag]) begin
        errors <= errors + 1;
        $error("vector %0d mode %0d a %h b %h w %h: got %h %h, expected %h %h", out_tag,
               vector_mode[out_tag], vector_a[out_tag], vector_b[out_tag], vector_w[out_tag],
               out_a, out_b, expect_a[out_tag], expect_b[out_tag]);
      end
    end
  end

  initial begin
    string path;
    int seed;
    int index;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=FILE is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);
    if (vector_a.size() == 0 || vector_a.size() > MAX_VECTORS) begin
      $fatal(1, "vector count %0d out of range", vector_a.size());
    end

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_mode = LANE_DIT;
    in_a = '0;
    in_b = '0;
    in_w = '0;
    in_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // back-to-back issue with random gaps
    index = 0;
    while (index < vector_a.size()) begin
      @(posedge clk);
      if ($urandom_range(7) != 0) begin
        in_valid <= 1'b1;
        in_mode <= vector_mode[index];
        in_a <= vector_a[index];
        in_b <= vector_b[index];
        in_w <= vector_w[index];
        in_tag <= TAG_W'(index);
        index++;
      end else begin
        in_valid <= 1'b0;
        in_a <= 'x;
        in_b <= 'x;
        in_w <= 'x;
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;

    repeat (LANE_LATENCY + 4) @(posedge clk);
    if (checked != vector_a.size()) begin
      $error("%0d of %0d vectors returned", checked, vector_a.size());
    end
    if (errors != 0 || checked != vector_a.size()) $error("lane test failed, %0d errors", errors);
    else $display("lane test passed, %0d vectors at FIELD_W %0d", checked, FIELD_W);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  a_no_unknown_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

endmodule
