module tb_lane
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
);

  localparam int unsigned TAG_W = 16;
  localparam int unsigned MAX_VECTORS = 1 << TAG_W;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic i_clk;
  logic i_rst_n;
  logic i_valid;
  lane_mode_e i_mode;
  logic [FIELD_W-1:0] i_a;
  logic [FIELD_W-1:0] i_b;
  logic [FIELD_W-1:0] i_w;
  logic [TAG_W-1:0] i_tag;
  logic o_valid;
  logic [FIELD_W-1:0] o_a;
  logic [FIELD_W-1:0] o_b;
  logic [TAG_W-1:0] o_tag;

  bnt_lane #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (TAG_W)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_mode (i_mode),
      .i_a    (i_a),
      .i_b    (i_b),
      .i_w    (i_w),
      .i_tag  (i_tag),
      .o_valid(o_valid),
      .o_a    (o_a),
      .o_b    (o_b),
      .o_tag  (o_tag)
  );

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  // vectors
  lane_mode_e vector_mode[$];
  logic [FIELD_W-1:0] vector_a[$];
  logic [FIELD_W-1:0] vector_b[$];
  logic [FIELD_W-1:0] vector_w[$];
  logic [FIELD_W-1:0] expect_a[$];
  logic [FIELD_W-1:0] expect_b[$];

  task automatic load_vectors(input string path);
    int fd;
    int mode;
    logic [FIELD_W-1:0] a, b, w, x, y;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d %h %h %h %h %h", mode, a, b, w, x, y
    ) == 6) begin
      vector_mode.push_back(lane_mode_e'(mode));
      vector_a.push_back(a);
      vector_b.push_back(b);
      vector_w.push_back(w);
      expect_a.push_back(x);
      expect_b.push_back(y);
    end
    $fclose(fd);
  endtask

  // scoreboard
  longint cycle;
  longint issue_cycle[MAX_VECTORS];
  int checked;
  int errors;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checked <= 0;
      errors  <= 0;
    end
    if (i_rst_n && i_valid) issue_cycle[i_tag] <= cycle;
    if (i_rst_n && o_valid) begin
      checked <= checked + 1;
      if (cycle - issue_cycle[o_tag] != longint'(LANE_LATENCY)) begin
        errors <= errors + 1;
        $error("vector %0d returned after %0d cycles", o_tag, cycle - issue_cycle[o_tag]);
      end
      if (o_a !== expect_a[o_tag] || o_b !== expect_b[o_tag]) begin
        errors <= errors + 1;
        $error("vector %0d mode %0d a %h b %h w %h: got %h %h, expected %h %h", o_tag,
               vector_mode[o_tag], vector_a[o_tag], vector_b[o_tag], vector_w[o_tag], o_a, o_b,
               expect_a[o_tag], expect_b[o_tag]);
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

    i_rst_n = 1'b0;
    i_valid = 1'b0;
    i_mode = LANE_DIT;
    i_a = '0;
    i_b = '0;
    i_w = '0;
    i_tag = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    // back-to-back issue with random gaps
    index = 0;
    while (index < vector_a.size()) begin
      @(posedge i_clk);
      if ($urandom_range(7) != 0) begin
        i_valid <= 1'b1;
        i_mode <= vector_mode[index];
        i_a <= vector_a[index];
        i_b <= vector_b[index];
        i_w <= vector_w[index];
        i_tag <= TAG_W'(index);
        index++;
      end else begin
        i_valid <= 1'b0;
        i_a <= 'x;
        i_b <= 'x;
        i_w <= 'x;
      end
    end
    @(posedge i_clk);
    i_valid <= 1'b0;

    repeat (LANE_LATENCY + 4) @(posedge i_clk);
    if (checked != vector_a.size()) begin
      $error("%0d of %0d vectors returned", checked, vector_a.size());
    end
    if (errors != 0 || checked != vector_a.size()) $error("lane test failed, %0d errors", errors);
    else $display("lane test passed, %0d vectors at FIELD_W %0d", checked, FIELD_W);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  a_no_unknown_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

endmodule
