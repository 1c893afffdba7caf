module bnt_msm_loader_formal
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 8,
    parameter logic [MSM_MAX_W-1:0] MODULUS = 251,
    parameter logic [SCALAR_W-1:0] SCALAR_MODULUS = 241,
    parameter int unsigned RESET_CYCLES = 1
) (
    input logic i_clk,

    // controller
    input logic                  i_start,
    input logic [   MSM_N_W-1:0] i_n,
    input logic [AXI_ADDR_W-1:0] i_points,
    input logic [AXI_ADDR_W-1:0] i_scalars,
    input logic                  i_abort,

    // DMA and recoder
    input logic                    i_chunk_ready,
    input logic                    i_beat_valid,
    input logic [CHUNK_SLOT_W-1:0] i_beat_slot,
    input logic                    i_beat_points,
    input logic [CHUNK_BEAT_W-1:0] i_beat_beat,
    input logic                    i_beat_error,
    input logic [  AXI_DATA_W-1:0] i_beat_data,
    input logic                    i_ready,

    // watched item, taken at each start
    input logic [MSM_INDEX_W-1:0] i_watch,

    output logic o_rst_n,
    output logic o_env_start,
    output logic o_env_beat,
    output logic o_ok_order,
    output logic o_ok_state,
    output logic o_ok_bad,

    // release and report, for the reach of the bounded proof
    output logic                   o_pop,
    output logic [MSM_INDEX_W-1:0] o_index,
    output logic                   o_bad_valid,
    output logic [MSM_INDEX_W-1:0] o_bad_index
);

  localparam int unsigned SLOT_ITEM_W = $clog2(CHUNK_POINTS);
  localparam int unsigned SCALAR_CHUNK_SHIFT = $clog2(CHUNK_POINTS * SCALAR_BYTES);
  localparam int unsigned POINT_CHUNK_SHIFT = $clog2(CHUNK_POINTS * POINT_BYTES);
  localparam int unsigned OUT_DEPTH = 3;
  // the output queue holds {index, infinity, x, y, scalar}
  localparam int unsigned OUT_W = MSM_INDEX_W + 1 + 2 * FIELD_W + SCALAR_W;

  logic [1:0] reset_count_r = '0;
  logic rst_n;

  // loader ports
  chunk_beat_t beat;
  logic chunk_valid;
  chunk_req_t chunk;
  logic valid;
  logic [MSM_INDEX_W-1:0] index;
  logic [FIELD_W-1:0] x;
  logic [FIELD_W-1:0] y;
  logic infinity;
  logic [SCALAR_W-1:0] scalar;
  logic bad_valid;
  logic [MSM_INDEX_W-1:0] bad_index;
  logic bad_point;
  logic bad_scalar;
  logic done;
  logic idle;
  logic pop;
  logic chunk_hs;

  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n = reset_count_r == 2'(RESET_CYCLES);
  assign o_rst_n = rst_n;

  assign beat = '{
          slot: i_beat_slot,
          kind: chunk_kind_e'(i_beat_points),
          beat: i_beat_beat,
          error: i_beat_error,
          data: i_beat_data
      };

  bnt_msm_loader #(
      .FIELD_W       (FIELD_W),
      .MODULUS       (MODULUS),
      .SCALAR_MODULUS(SCALAR_MODULUS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_start      (i_start),
      .i_n          (i_n),
      .i_points     (i_points),
      .i_scalars    (i_scalars),
      .i_abort      (i_abort),
      .o_chunk_valid(chunk_valid),
      .i_chunk_ready(i_chunk_ready),
      .o_chunk      (chunk),
      .i_beat_valid (i_beat_valid),
      .i_beat       (beat),
      .o_valid      (valid),
      .i_ready      (i_ready),
      .o_index      (index),
      .o_x          (x),
      .o_y          (y),
      .o_inf        (infinity),
      .o_scalar     (scalar),
      .o_bad_valid  (bad_valid),
      .o_bad_index  (bad_index),
      .o_bad_point  (bad_point),
      .o_bad_scalar (bad_scalar),
      .o_done       (done),
      .o_idle       (idle)
  );

  assign pop = valid && i_ready;
  assign o_pop = pop;
  assign o_index = index;
  assign o_bad_valid = bad_valid;
  assign o_bad_index = bad_index;
  assign chunk_hs = chunk_valid && i_chunk_ready;

  // beats requested and not yet returned, which the DMA returns once each in any order
  logic [CHUNK_SLOTS-1:0][CHUNK_SCALAR_BEATS-1:0] owed_scalars_r;
  logic [CHUNK_SLOTS-1:0][ CHUNK_POINT_BEATS-1:0] owed_points_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owed_scalars_r <= '0;
      owed_points_r  <= '0;
    end else begin
      for (int beat_index = 0; beat_index < CHUNK_POINT_BEATS; beat_index++) begin
        if (chunk_hs && chunk.kind == CHUNK_POINTS_KIND && beat_index < 32'(chunk.beats)) begin
          owed_points_r[chunk.slot][beat_index] <= 1'b1;
        end
        if (chunk_hs && chunk.kind == CHUNK_SCALARS && beat_index < 32'(chunk.beats) &&
            beat_index < CHUNK_SCALAR_BEATS) begin
          owed_scalars_r[chunk.slot][beat_index] <= 1'b1;
        end
      end
      if (i_beat_valid && i_beat_points) owed_points_r[i_beat_slot][i_beat_beat] <= 1'b0;
      if (i_beat_valid && !i_beat_points) begin
        owed_scalars_r[i_beat_slot][i_beat_beat[$clog2(CHUNK_SCALAR_BEATS)-1:0]] <= 1'b0;
      end
    end
  end

  // rules of the neighbours: a pass starts only while idle with 1 to 2^26 items, and a beat
  // comes only for a requested beat that has not yet returned
  assign o_env_start = !i_start || (idle && i_n != '0 && i_n <= MSM_N_W'(1 << MSM_LOG_N_MAX));
  assign o_env_beat = !i_beat_valid || (i_beat_points ? owed_points_r[i_beat_slot][i_beat_beat] :
      (32'(i_beat_beat) < CHUNK_SCALAR_BEATS &&
      owed_scalars_r[i_beat_slot][i_beat_beat[$clog2(
      CHUNK_SCALAR_BEATS
  )-1:0]]));

  // release order: the k-th item taken since the start has index k, and done means all N
  logic started_r;
  logic [MSM_N_W-1:0] n_r;
  logic [MSM_N_W-1:0] popped_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      started_r <= 1'b0;
      n_r <= '0;
      popped_r <= '0;
    end else if (i_start) begin
      started_r <= 1'b1;
      n_r <= i_n;
      popped_r <= '0;
    end else if (pop) begin
      popped_r <= popped_r + 1'b1;
    end
  end

  assign o_ok_order = !rst_n || ((!pop || (started_r && MSM_N_W'(index) == popped_r &&
      popped_r < n_r)) && (!done || popped_r == n_r));

  // release pipeline against the count taken, which makes the order inductive
  logic [MSM_N_W-1:0] fifo_count;
  logic [MSM_N_W-1:0] s1;
  logic fifo_ok;

  assign fifo_count = MSM_N_W'(u_dut.u_out_fifo.count_r);
  assign s1 = MSM_N_W'(u_dut.s1_valid_r);

  always_comb begin
    fifo_ok = 32'(u_dut.u_out_fifo.count_r) <= OUT_DEPTH && 32'(u_dut.u_out_fifo.rd_ptr_r) < OUT_DEPTH &&
        32'(u_dut.u_out_fifo.wr_ptr_r) ==
        (32'(u_dut.u_out_fifo.rd_ptr_r) + 32'(u_dut.u_out_fifo.count_r)) % OUT_DEPTH;
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      if (entry < 32'(u_dut.u_out_fifo.count_r) &&
          u_dut.u_out_fifo.entry_r[(32'(u_dut.u_out_fifo.rd_ptr_r) + entry) % OUT_DEPTH]
          [OUT_W-1-:MSM_INDEX_W] != MSM_INDEX_W'(popped_r + MSM_N_W'(entry))) begin
        fifo_ok = 1'b0;
      end
    end
  end

  // issued counts the items issued since the start, and the index register wraps after 2^26
  logic [MSM_N_W-1:0] issued;

  assign issued = n_r - u_dut.rel_left_r;

  assign o_ok_state = !rst_n || (fifo_ok && MSM_N_W'(u_dut.occupancy_r) == fifo_count + s1 &&
      (started_r || (!u_dut.pass_active_r && !u_dut.rel_more_r && !u_dut.s1_valid_r &&
      fifo_count == '0)) &&
      (!started_r || (u_dut.rel_left_r <= n_r && MSM_INDEX_W'(issued) == u_dut.rel_index_r &&
      u_dut.rel_next_r == u_dut.rel_index_r + 1'b1 &&
      u_dut.rel_more_r == (u_dut.rel_left_r != '0) &&
      u_dut.rel_last_r == (u_dut.rel_left_r == MSM_N_W'(1)) &&
      n_r != '0 && n_r <= MSM_N_W'(1 << MSM_LOG_N_MAX) &&
      (!u_dut.s1_valid_r || u_dut.stopped_r || u_dut.aborting_r ||
      u_dut.s1_index_r == MSM_INDEX_W'(popped_r + fifo_count)) &&
      (32'(issued) == 32'(popped_r) + 32'(fifo_count) + 32'(s1) ||
      ((u_dut.stopped_r || u_dut.aborting_r) &&
      32'(issued) > 32'(popped_r) + 32'(fifo_count) + 32'(s1))))) &&
      (!u_dut.pass_active_r || !u_dut.aborting_r));

  // the watched item: its beats are found by the address of their request, and its checks are
  // those of the interface specification
  logic [MSM_INDEX_W-1:0] watch_r;
  logic [AXI_ADDR_W-1:0] points_base_r;
  logic [AXI_ADDR_W-1:0] scalars_base_r;
  logic aborted_r;
  logic [CHUNK_SLOTS-1:0][MSM_INDEX_W-1:0] scalar_chunk_r;
  logic [CHUNK_SLOTS-1:0][MSM_INDEX_W-1:0] point_chunk_r;
  logic got_x_r;
  logic got_y_r;
  logic got_scalar_r;
  logic error_r;
  logic inf_r;
  logic x_bad_r;
  logic y_bad_r;
  logic y_nonzero_r;
  logic scalar_bad_r;
  logic [MSM_INDEX_W-1:0] beat_first;
  logic watched_x;
  logic watched_y;
  logic watched_scalar;
  logic [AXI_DATA_W-1:0] reserved_x;
  logic [AXI_DATA_W-1:0] reserved_y;
  logic [SCALAR_W-1:0] watched_half;
  logic arrived;
  logic point_bad;
  logic clean;

  assign beat_first = i_beat_points ?
      (point_chunk_r[i_beat_slot] << SLOT_ITEM_W) + MSM_INDEX_W'(i_beat_beat >> 1) :
      (scalar_chunk_r[i_beat_slot] << SLOT_ITEM_W) + MSM_INDEX_W'({i_beat_beat, 1'b0});
  assign watched_x = i_beat_valid && !aborted_r && i_beat_points && !i_beat_beat[0] &&
      beat_first == watch_r;
  assign watched_y = i_beat_valid && !aborted_r && i_beat_points && i_beat_beat[0] &&
      beat_first == watch_r;
  assign watched_scalar = i_beat_valid && !aborted_r && !i_beat_points &&
      beat_first == {watch_r[MSM_INDEX_W-1:1], 1'b0};

  always_comb begin
    reserved_x = i_beat_data;
    reserved_x[FIELD_W-1:0] = '0;
    reserved_x[POINT_INF_BIT] = 1'b0;
    reserved_y = i_beat_data;
    reserved_y[FIELD_W-1:0] = '0;
  end

  assign watched_half = watch_r[0] ? i_beat_data[AXI_DATA_W-1:SCALAR_W] : i_beat_data[SCALAR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_start) begin
      got_x_r <= 1'b0;
      got_y_r <= 1'b0;
      got_scalar_r <= 1'b0;
      error_r <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      if (i_abort) aborted_r <= 1'b1;
      if (watched_x) begin
        got_x_r <= 1'b1;
        inf_r <= i_beat_data[POINT_INF_BIT];
        x_bad_r <= i_beat_data[FIELD_W-1:0] >= FIELD_W'(MODULUS) || reserved_x != '0 ||
            (i_beat_data[POINT_INF_BIT] && i_beat_data[FIELD_W-1:0] != '0);
      end
      if (watched_y) begin
        got_y_r <= 1'b1;
        y_bad_r <= i_beat_data[FIELD_W-1:0] >= FIELD_W'(MODULUS) || reserved_y != '0;
        y_nonzero_r <= i_beat_data[FIELD_W-1:0] != '0;
      end
      if (watched_scalar) begin
        got_scalar_r <= 1'b1;
        scalar_bad_r <= watched_half >= SCALAR_MODULUS;
      end
      if ((watched_x || watched_y || watched_scalar) && i_beat_error) error_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      watch_r <= i_watch;
      points_base_r <= i_points;
      scalars_base_r <= i_scalars;
    end
    if (chunk_hs && chunk.kind == CHUNK_SCALARS) begin
      scalar_chunk_r[chunk.slot] <= MSM_INDEX_W'((chunk.addr - scalars_base_r) >> SCALAR_CHUNK_SHIFT);
    end
    if (chunk_hs && chunk.kind == CHUNK_POINTS_KIND) begin
      point_chunk_r[chunk.slot] <= MSM_INDEX_W'((chunk.addr - points_base_r) >> POINT_CHUNK_SHIFT);
    end
  end

  assign arrived = got_x_r && got_y_r && got_scalar_r;
  assign point_bad = x_bad_r || y_bad_r || (inf_r && y_nonzero_r);
  assign clean = arrived && !error_r && !point_bad && !scalar_bad_r;

  // The watched item is reported exactly when it is the first bad one, and nothing at or after
  // a bad or failed item is released. Every item before a reported one was clean.
  assign o_ok_bad = !rst_n || !started_r || ((!(bad_valid && bad_index == watch_r) ||
      (arrived && !error_r && (point_bad || scalar_bad_r) && bad_point == point_bad &&
      bad_scalar == scalar_bad_r)) && (!(bad_valid && watch_r < bad_index) || clean) &&
      (!(pop && index >= watch_r) || clean) && (!(done && MSM_N_W'(watch_r) < n_r) || clean));

endmodule
