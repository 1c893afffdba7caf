module bnt_msm_loader_formal_tb
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned FIELD_W = 8;
  localparam int unsigned Q = 251;
  localparam int unsigned R = 241;
  localparam int unsigned PASS_CYCLES = 3000;

  logic clk = 1'b0;
  logic start;
  logic [MSM_N_W-1:0] n;
  logic [AXI_ADDR_W-1:0] points;
  logic [AXI_ADDR_W-1:0] scalars;
  logic abort;
  logic chunk_ready;
  logic beat_valid;
  logic [CHUNK_SLOT_W-1:0] beat_slot;
  logic beat_points;
  logic [CHUNK_BEAT_W-1:0] beat_beat;
  logic beat_error;
  logic [AXI_DATA_W-1:0] beat_data;
  logic ready;
  logic [MSM_INDEX_W-1:0] watch;
  logic rst_n;
  logic env_start;
  logic env_beat;
  logic ok_order;
  logic ok_state;
  logic ok_bad;
  int unsigned bad_item;
  int unsigned bad_kind;
  int unsigned error_item;
  int unsigned passes;
  int unsigned reports;
  int unsigned released;
  int unsigned watched_released;

  always #5 clk = !clk;

  bnt_msm_loader_formal #(
      .FIELD_W     (FIELD_W),
      .RESET_CYCLES(3)
  ) u_harness (
      .i_clk        (clk),
      .i_start      (start),
      .i_n          (n),
      .i_points     (points),
      .i_scalars    (scalars),
      .i_abort      (abort),
      .i_chunk_ready(chunk_ready),
      .i_beat_valid (beat_valid),
      .i_beat_slot  (beat_slot),
      .i_beat_points(beat_points),
      .i_beat_beat  (beat_beat),
      .i_beat_error (beat_error),
      .i_beat_data  (beat_data),
      .i_ready      (ready),
      .i_watch      (watch),
      .o_rst_n      (rst_n),
      .o_env_start  (env_start),
      .o_env_beat   (env_beat),
      .o_ok_order   (ok_order),
      .o_ok_state   (ok_state),
      .o_ok_bad     (ok_bad),
      .o_pop        (),
      .o_index      (),
      .o_bad_valid  (),
      .o_bad_index  ()
  );

  // memory image of item i, with one offender of a random kind and one item with read errors
  function automatic logic [AXI_DATA_W-1:0] point_beat(input int unsigned item, input bit y_beat);
    logic [AXI_DATA_W-1:0] data;
    data = '0;
    data[FIELD_W-1:0] = FIELD_W'(y_beat ? (item * 13 + 5) % Q : (item * 7 + 3) % Q);
    if (item == bad_item) begin
      case (bad_kind)
        0: if (!y_beat) data[FIELD_W-1:0] = FIELD_W'(Q + item % 5);
        1: if (y_beat) data[FIELD_W-1:0] = FIELD_W'(Q);
        2: data[FIELD_W+$urandom_range(400, 0)] = 1'b1;
        3: begin
          if (!y_beat) data[FIELD_W-1:0] = '0;
          if (!y_beat) data[POINT_INF_BIT] = 1'b1;
          if (y_beat) data[FIELD_W-1:0] = FIELD_W'(item % (Q - 1) + 1);
        end
        default: ;
      endcase
    end
    return data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] scalar_beat(input int unsigned first);
    logic [AXI_DATA_W-1:0] data;
    data = '0;
    data[SCALAR_W-1:0] = SCALAR_W'((first * 11) % R);
    data[AXI_DATA_W-1:SCALAR_W] = SCALAR_W'(((first + 1) * 11) % R);
    if (bad_kind == 4 && bad_item == first) data[SCALAR_W-1:0] = SCALAR_W'(R);
    if (bad_kind == 4 && bad_item == first + 1) data[AXI_DATA_W-1:SCALAR_W] = '1;
    return data;
  endfunction

  // the DMA returns a random owed beat, placed by the chunk its request named
  task automatic offer_beat();
    int unsigned slot;
    int unsigned index;
    int unsigned item;
    bit found;
    found = 1'b0;
    beat_valid = 1'b0;
    if ($urandom_range(2, 0) == 0) return;
    for (int unsigned attempt = 0; attempt < 16 && !found; attempt++) begin
      slot = $urandom_range(CHUNK_SLOTS - 1, 0);
      if ($urandom_range(1, 0) == 0) begin
        index = $urandom_range(CHUNK_POINT_BEATS - 1, 0);
        if (u_harness.owed_points_r[slot][index]) begin
          found = 1'b1;
          beat_points = 1'b1;
          item = u_harness.point_chunk_r[slot] * CHUNK_POINTS + index / 2;
          beat_data = point_beat(item, index[0]);
        end
      end else begin
        index = $urandom_range(CHUNK_SCALAR_BEATS - 1, 0);
        if (u_harness.owed_scalars_r[slot][index]) begin
          found = 1'b1;
          beat_points = 1'b0;
          item = u_harness.scalar_chunk_r[slot] * CHUNK_POINTS + 2 * index;
          beat_data = scalar_beat(item);
        end
      end
    end
    if (found) begin
      beat_valid = 1'b1;
      beat_slot  = CHUNK_SLOT_W'(slot);
      beat_beat  = CHUNK_BEAT_W'(index);
      beat_error = item == error_item || (!beat_points && item + 1 == error_item);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) offer_beat();
    chunk_ready = $urandom_range(3, 0) != 0;
    ready = $urandom_range(4, 0) != 0;
  end

  task automatic wait_idle();
    do @(negedge clk); while (!u_harness.idle);
  endtask

  initial begin
    start = 1'b0;
    abort = 1'b0;
    n = '0;
    points = '0;
    scalars = '0;
    watch = '0;
    beat_valid = 1'b0;
    beat_slot = '0;
    beat_points = 1'b0;
    beat_beat = '0;
    beat_error = 1'b0;
    beat_data = '0;
    passes = 0;
    bad_item = '1;
    error_item = '1;
    bad_kind = 0;
    repeat (4) @(negedge clk);
    while ($time < CYCLES * 10) begin
      wait_idle();
      n = MSM_N_W'($urandom_range(300, 1));
      points = AXI_ADDR_W'($urandom_range(1000, 0)) << 7;
      scalars = AXI_ADDR_W'($urandom_range(1000, 0)) << 6;
      bad_kind = $urandom_range(5, 0);
      bad_item = ($urandom_range(1, 0) == 0) ? $urandom_range(32'(n) - 1, 0) : '1;
      error_item = ($urandom_range(5, 0) == 0) ? $urandom_range(32'(n) - 1, 0) : '1;
      watch = MSM_INDEX_W
          '(($urandom_range(2, 0) == 0 && bad_item < n) ? bad_item : $urandom_range(32'(n) - 1, 0));
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      for (int unsigned cycle = 0; cycle < PASS_CYCLES; cycle++) begin
        if (u_harness.done || u_harness.bad_valid || $urandom_range(2999, 0) == 0) break;
        @(negedge clk);
      end
      // a pass that met a read error or a bad item is aborted, as the controller does
      if (!u_harness.done) begin
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
      end
      passes++;
    end
    wait_idle();
    if (passes == 0 || reports == 0 || watched_released == 0) begin
      $error("loader: no pass, no report or the watched item never released");
    end
    $display(
        "loader: %0d passes, %0d items released, %0d bad items reported, %0d watched items released",
        passes, released, reports, watched_released);
    $finish;
  end

  initial begin
    reports = 0;
    released = 0;
    watched_released = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.pop) released <= released + 1;
      if (u_harness.pop && u_harness.index == u_harness.watch_r) begin
        watched_released <= watched_released + 1;
      end
      if (u_harness.bad_valid && !$past(u_harness.bad_valid)) reports <= reports + 1;
      if (!(env_start && env_beat)) $error("loader: testbench broke a rule of the environment");
      if (!(ok_order && ok_state && ok_bad)) $error("loader: harness flag low");
    end
  end

endmodule
