module tb_agen
  import bnt_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 6,
    parameter int unsigned FIELD_W = 16,
    parameter logic [255:0] MODULUS = 256'h3001
);

  localparam int unsigned ELEMENTS = 1 << LOG_ONCHIP;
  localparam int unsigned LANE_TAG_W = 2 * LOG_ONCHIP + 1;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned JOB_TIMEOUT_CYCLES = 200000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // compute request
  logic cmp_valid;
  cmp_req_t cmp_req;
  logic cmp_ready;
  logic cmp_done;
  logic cmp_buf;

  // scratchpad compute ports
  logic [2*LANES-1:0] crd_valid;
  logic [2*LANES-1:0][LOG_ONCHIP-1:0] crd_addr;
  logic [2*LANES-1:0][FIELD_W-1:0] crd_data;
  logic [2*LANES-1:0] cwr_valid;
  logic [2*LANES-1:0][LOG_ONCHIP-1:0] cwr_addr;
  logic [2*LANES-1:0][FIELD_W-1:0] cwr_data;

  // scratchpad dma ports, from the bench tasks or from the background traffic
  logic dwr_valid;
  logic dwr_buf;
  logic [1:0][LOG_ONCHIP-1:0] dwr_addr;
  logic [1:0][FIELD_W-1:0] dwr_data;
  logic drd_valid;
  logic drd_buf;
  logic [1:0][LOG_ONCHIP-1:0] drd_addr;
  logic [1:0][FIELD_W-1:0] drd_data;
  logic bench_dwr_valid;
  logic bench_dwr_buf;
  logic [1:0][LOG_ONCHIP-1:0] bench_dwr_addr;
  logic [1:0][FIELD_W-1:0] bench_dwr_data;
  logic bench_drd_valid;
  logic bench_drd_buf;
  logic [1:0][LOG_ONCHIP-1:0] bench_drd_addr;
  logic traffic_dwr_valid;
  logic traffic_drd_valid;
  logic traffic_buf;
  logic [1:0][LOG_ONCHIP-1:0] traffic_addr;
  logic [1:0][FIELD_W-1:0] traffic_data;
  logic computing;

  assign dwr_valid = computing ? traffic_dwr_valid : bench_dwr_valid;
  assign dwr_buf   = computing ? traffic_buf : bench_dwr_buf;
  assign dwr_addr  = computing ? traffic_addr : bench_dwr_addr;
  assign dwr_data  = computing ? traffic_data : bench_dwr_data;
  assign drd_valid = computing ? traffic_drd_valid : bench_drd_valid;
  assign drd_buf   = computing ? traffic_buf : bench_drd_buf;
  assign drd_addr  = computing ? traffic_addr : bench_drd_addr;

  // twiddle reads
  logic [LANES-1:0] twr_valid;
  logic twr_buf;
  logic [LANES-1:0][LOG_ONCHIP-1:0] twr_addr;
  logic [LANES-1:0][FIELD_W-1:0] twr_data;

  // lanes
  logic [LANES-1:0] lane_in_valid;
  lane_mode_e lane_mode;
  logic [LANES-1:0][FIELD_W-1:0] lane_in_a;
  logic [LANES-1:0][FIELD_W-1:0] lane_in_b;
  logic [LANES-1:0][FIELD_W-1:0] lane_in_w;
  logic [LANES-1:0][LANE_TAG_W-1:0] lane_in_tag;
  logic [LANES-1:0] lane_out_valid;
  logic [LANES-1:0][FIELD_W-1:0] lane_out_a;
  logic [LANES-1:0][FIELD_W-1:0] lane_out_b;
  logic [LANES-1:0][LANE_TAG_W-1:0] lane_out_tag;
  logic [2:0] lane_ops;
  logic [2:0] scale_ops;
  logic factor_ready;
  logic factor_used;

  bnt_agen #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_agen (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cmp_valid   (cmp_valid),
      .i_cmp         (cmp_req),
      .o_cmp_ready   (cmp_ready),
      .o_cmp_done    (cmp_done),
      .o_cmp_buf     (cmp_buf),
      .o_crd_valid   (crd_valid),
      .o_crd_addr    (crd_addr),
      .i_crd_data    (crd_data),
      .o_cwr_valid   (cwr_valid),
      .o_cwr_addr    (cwr_addr),
      .o_cwr_data    (cwr_data),
      .o_twr_valid   (twr_valid),
      .o_twr_buf     (twr_buf),
      .o_twr_addr    (twr_addr),
      .i_twr_data    (twr_data),
      .o_lane_valid  (lane_in_valid),
      .o_lane_mode   (lane_mode),
      .o_lane_a      (lane_in_a),
      .o_lane_b      (lane_in_b),
      .o_lane_w      (lane_in_w),
      .o_lane_tag    (lane_in_tag),
      .i_lane_valid  (lane_out_valid),
      .i_lane_a      (lane_out_a),
      .i_lane_b      (lane_out_b),
      .i_lane_tag    (lane_out_tag),
      .o_lane_ops    (lane_ops),
      .o_scale_ops   (scale_ops),
      .i_factor_ready(factor_ready),
      .o_factor_used (factor_used)
  );

  bnt_spad #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_spad (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmp_buf  (cmp_buf),
      .i_crd_valid(crd_valid),
      .i_crd_addr (crd_addr),
      .o_crd_data (crd_data),
      .i_cwr_valid(cwr_valid),
      .i_cwr_addr (cwr_addr),
      .i_cwr_data (cwr_data),
      .i_dwr_valid(dwr_valid),
      .i_dwr_buf  (dwr_buf),
      .i_dwr_addr (dwr_addr),
      .i_dwr_data (dwr_data),
      .i_drd_valid(drd_valid),
      .i_drd_buf  (drd_buf),
      .i_drd_addr (drd_addr),
      .o_drd_data (drd_data)
  );

  tb_twiddle_model #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_twiddle (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_rd_valid(twr_valid),
      .i_rd_buf  (twr_buf),
      .i_rd_addr (twr_addr),
      .o_rd_data (twr_data)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bnt_lane #(
        .FIELD_W(FIELD_W),
        .MODULUS(MODULUS),
        .TAG_W  (LANE_TAG_W)
    ) u_lane (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(lane_in_valid[lane]),
        .i_mode (lane_mode),
        .i_a    (lane_in_a[lane]),
        .i_b    (lane_in_b[lane]),
        .i_w    (lane_in_w[lane]),
        .i_tag  (lane_in_tag[lane]),
        .o_valid(lane_out_valid[lane]),
        .o_a    (lane_out_a[lane]),
        .o_b    (lane_out_b[lane]),
        .o_tag  (lane_out_tag[lane])
    );
  end

  // job image
  logic [FIELD_W-1:0] image[ELEMENTS];
  logic [FIELD_W-1:0] expected[ELEMENTS];
  logic [FIELD_W-1:0] factor_table[ELEMENTS];
  longint cycle;
  longint lane_op_count;
  longint scale_op_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      lane_op_count <= 0;
      scale_op_count <= 0;
    end else begin
      cycle <= cycle + 1;
      lane_op_count <= lane_op_count + longint'(lane_ops);
      scale_op_count <= scale_op_count + longint'(scale_ops);
    end
  end

  // factor handshake of the running job
  int job_index;
  logic job_waits;
  logic job_factor_buf;
  int handshake_errors;
  int used_pulses;
  longint last_read_cycle;
  longint last_factor_read_cycle;

  always @(posedge clk) begin
    int unsigned valid_lanes;
    if (rst_n && computing) begin
      if (|crd_valid) last_read_cycle = cycle;
      if (|twr_valid && twr_buf == job_factor_buf) begin
        last_factor_read_cycle = cycle;
        if (job_waits && !factor_ready) begin
          handshake_errors++;
          $error("job %0d: factor read at cycle %0d while the factor ready is low", job_index,
                 cycle);
        end
      end
      if (factor_used) begin
        used_pulses++;
        if (!job_waits) begin
          handshake_errors++;
          $error("job %0d: factor used pulse from a job that does not wait", job_index);
        end else if (cycle <= last_factor_read_cycle + TW_RD_LATENCY) begin
          handshake_errors++;
          $error("job %0d: factor used at cycle %0d, last factor read at cycle %0d", job_index,
                 cycle, last_factor_read_cycle);
        end
      end
      valid_lanes = $countones(lane_in_valid);
      if (scale_ops != (lane_mode == LANE_SCALE ? 3'(valid_lanes) : 3'd0)) begin
        handshake_errors++;
        $error("job %0d: %0d scale ops with %0d lanes in mode %s", job_index, scale_ops,
               valid_lanes, lane_mode.name());
      end
    end else if (rst_n && factor_used) begin
      handshake_errors++;
      $error("factor used pulse outside a job");
    end
  end

  // The table is garbage until the ready rises and again from the cycle after the used pulse,
  // as when the twiddle unit builds the next table, so a read outside the window corrupts
  // the result as well as tripping the check above.
  task automatic scramble_factors(input logic buffer, input int unsigned count);
    for (int unsigned element = 0; element < count; element++) begin
      u_twiddle.write_entry(buffer, element, FIELD_W'($urandom));
    end
  endtask

  task automatic drive_factor_ready(input int passes, input int delay, input logic buffer,
                                    input int unsigned count);
    for (int pass = 0; pass < passes; pass++) begin
      repeat (delay) @(negedge clk);
      if (delay > 0 && cycle - last_read_cycle < longint'(LANE_LATENCY + 8)) begin
        handshake_errors++;
        $error("job %0d: factor ready is not late, last read at cycle %0d, ready at %0d",
               job_index, last_read_cycle, cycle);
      end
      for (int unsigned element = 0; element < count; element++) begin
        u_twiddle.write_entry(buffer, element, factor_table[element]);
      end
      factor_ready = 1'b1;
      @(negedge clk);
      while (!factor_used) @(negedge clk);
      @(negedge clk);
      factor_ready = 1'b0;
      scramble_factors(buffer, count);
    end
  endtask

  task automatic dma_write(input logic buffer, input int unsigned count);
    for (int unsigned element = 0; element < count; element += 2) begin
      bench_dwr_valid <= 1'b1;
      bench_dwr_buf <= buffer;
      bench_dwr_addr[0] <= LOG_ONCHIP'(element);
      bench_dwr_addr[1] <= LOG_ONCHIP'(element + 1);
      bench_dwr_data[0] <= image[element];
      bench_dwr_data[1] <= element + 1 < count ? image[element+1] : '0;
      @(posedge clk);
    end
    bench_dwr_valid <= 1'b0;
  endtask

  task automatic dma_check(input logic buffer, input int unsigned count, input int job,
                           inout int errors);
    for (int unsigned element = 0; element < count + 4; element += 2) begin
      if (element < count) begin
        bench_drd_valid <= 1'b1;
        bench_drd_buf <= buffer;
        bench_drd_addr[0] <= LOG_ONCHIP'(element);
        bench_drd_addr[1] <= LOG_ONCHIP'(element + 1);
      end else begin
        bench_drd_valid <= 1'b0;
      end
      @(posedge clk);

      // data of the read two cycles back
      if (element >= 4 + 2 * SPAD_RD_LATENCY - 4 && element - 2 * SPAD_RD_LATENCY < count) begin
        for (int half = 0; half < 2; half++) begin
          int unsigned index;
          index = element - 2 * SPAD_RD_LATENCY + half;
          if (index < count && drd_data[half] !== expected[index]) begin
            errors++;
            $error("job %0d element %0d: got %h, expected %h", job, index, drd_data[half],
                   expected[index]);
          end
        end
      end
    end
    bench_drd_valid <= 1'b0;
  endtask

  // dma traffic on the other buffer while the compute runs, a read or a write per cycle
  always_ff @(posedge clk) begin
    int unsigned choice;
    int unsigned row;
    choice = $urandom_range(3);
    row = $urandom_range(ELEMENTS / 2 - 1);
    traffic_dwr_valid <= choice == 0;
    traffic_drd_valid <= choice == 1;
    traffic_buf <= !cmp_req.buf_sel;
    traffic_addr[0] <= LOG_ONCHIP'(2 * row);
    traffic_addr[1] <= LOG_ONCHIP'(2 * row + 1);
    traffic_data[0] <= FIELD_W'($urandom);
    traffic_data[1] <= FIELD_W'($urandom);
  end

  initial begin
    string path;
    int file;
    int seed;
    int jobs;
    int errors;
    int checked;
    longint start;
    longint cycles;
    longint ops;
    longint scale_ops_before;
    longint expected_ops;
    longint expected_scale_ops;
    longint ideal;
    int log_n;
    int log_m;
    int dif;
    int pre;
    int post;
    int skip;
    int table_scale;
    int buffer;
    int stage_buf;
    int factor_buf;
    int factor_wait;
    int ready_delay;
    int perf;
    int perf_slack;
    int waiting_passes;
    int lanes_used;
    int coset_pre;
    int coset_post;
    int scale_passes;
    logic [FIELD_W-1:0] scale_const;
    logic [FIELD_W-1:0] in_value;
    logic [FIELD_W-1:0] out_value;
    logic [FIELD_W-1:0] stage_value;
    logic [FIELD_W-1:0] factor_value;
    int unsigned count;

    if (!$value$plusargs("jobs=%s", path)) $fatal(1, "+jobs=FILE is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("perf_slack=%d", perf_slack)) perf_slack = -1;
    void'($urandom(seed));
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%d", jobs) != 1 || jobs <= 0) $fatal(1, "bad job count in %s", path);

    errors = 0;
    checked = 0;
    computing = 1'b0;
    rst_n = 1'b0;
    cmp_valid = 1'b0;
    cmp_req = '0;
    bench_dwr_valid = 1'b0;
    bench_dwr_buf = 1'b0;
    bench_dwr_addr = '0;
    bench_dwr_data = '0;
    bench_drd_valid = 1'b0;
    bench_drd_buf = 1'b0;
    bench_drd_addr = '0;
    factor_ready = 1'b0;
    job_waits = 1'b0;
    job_factor_buf = 1'b0;
    handshake_errors = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int job = 0; job < jobs; job++) begin
      if ($fscanf(
              file,
              "%d %d %d %d %d %d %d %h %d %d %d %d %d %d %d %d",
              log_n,
              log_m,
              dif,
              pre,
              post,
              skip,
              table_scale,
              scale_const,
              buffer,
              stage_buf,
              factor_buf,
              factor_wait,
              ready_delay,
              perf,
              coset_pre,
              coset_post
          ) != 16) begin
        $fatal(1, "bad header of job %0d", job);
      end
      count = 1 << log_n;
      if (log_n > LOG_ONCHIP) $fatal(1, "job %0d does not fit", job);
      if ((coset_pre != 0 || coset_post != 0) && log_n != LOG_ONCHIP) begin
        $fatal(1, "coset job %0d must fill the buffer for its table at entry %0d", job,
               ELEMENTS / 2);
      end
      scale_passes = pre + post + coset_pre + coset_post;
      if (perf != 0 && perf_slack < 0) $fatal(1, "job %0d checks its cycles: +perf_slack=N", job);
      waiting_passes = factor_wait != 0 && table_scale != 0 ? pre + post : 0;
      for (int unsigned element = 0; element < count; element++) begin
        if ($fscanf(file, "%h %h %h %h", in_value, out_value, stage_value, factor_value) != 4) begin
          $fatal(1, "bad element %0d of job %0d", element, job);
        end
        image[element] = in_value;
        expected[element] = out_value;
        factor_table[element] = factor_value;
        u_twiddle.write_entry(stage_buf[0], element, stage_value);
        u_twiddle.write_entry(factor_buf[0], element, factor_value);
      end
      if (waiting_passes != 0) scramble_factors(factor_buf[0], count);

      dma_write(buffer[0], count);

      job_index = job;
      job_waits = waiting_passes != 0;
      job_factor_buf = factor_buf[0];
      used_pulses = 0;
      last_read_cycle = cycle;
      last_factor_read_cycle = -longint'(TW_RD_LATENCY) - 1;
      if (waiting_passes != 0) begin
        fork
          drive_factor_ready(waiting_passes, ready_delay, factor_buf[0], count);
        join_none
      end

      cmp_req <= '0;
      cmp_req.slot <= JOB_ID_W'(job);
      cmp_req.buf_sel <= buffer[0];
      cmp_req.log_n <= LOG_N_W'(log_n);
      cmp_req.log_m <= LOG_N_W'(log_m);
      cmp_req.factor_wait <= factor_wait[0];
      cmp_req.dif <= dif[0];
      cmp_req.pre_scale <= pre[0];
      cmp_req.post_scale <= post[0];
      cmp_req.skip_stages <= skip[0];
      cmp_req.scale_table <= table_scale[0];
      cmp_req.scale_const <= SLOT_W'(scale_const);
      cmp_req.stage_buf <= stage_buf[0];
      cmp_req.factor_buf <= factor_buf[0];
      cmp_req.coset_pre <= coset_pre[0];
      cmp_req.coset_post <= coset_post[0];
      cmp_valid <= 1'b1;
      @(posedge clk);
      while (!cmp_ready) @(posedge clk);
      cmp_valid <= 1'b0;
      start = cycle;
      ops = lane_op_count;
      scale_ops_before = scale_op_count;
      computing <= 1'b1;
      @(posedge clk);
      while (!cmp_done) begin
        if (cycle - start > longint'(JOB_TIMEOUT_CYCLES)) $fatal(1, "job %0d did not finish", job);
        @(posedge clk);
      end
      cycles = cycle - start;
      repeat (TW_RD_LATENCY + 2) @(posedge clk);
      computing <= 1'b0;
      @(posedge clk);
      disable fork;
      factor_ready = 1'b0;
      $display("job %0d: log_n %0d log_m %0d dif %0d pre %0d post %0d skip %0d table %0d wait %0d,",
               job, log_n, log_m, dif, pre, post, skip, table_scale, factor_wait,
               " coset %0d %0d, %0d cycles, %0d lane ops, %0d scale ops", coset_pre, coset_post,
               cycles, lane_op_count - ops, scale_op_count - scale_ops_before);

      // slot counts
      expected_scale_ops = longint'(scale_passes * count);
      expected_ops = expected_scale_ops + longint'(skip != 0 ? 0 : log_m * count / 2);
      if (lane_op_count - ops != expected_ops ||
          scale_op_count - scale_ops_before != expected_scale_ops) begin
        errors++;
        $error("job %0d: %0d lane ops and %0d scale ops, expected %0d and %0d", job,
               lane_op_count - ops, scale_op_count - scale_ops_before, expected_ops,
               expected_scale_ops);
      end
      if (used_pulses != waiting_passes) begin
        errors++;
        $error("job %0d: %0d factor used pulses for %0d waiting passes", job, used_pulses,
               waiting_passes);
      end

      // schedule length against one group per cycle and the lane latency
      lanes_used = count / 2 < LANES ? count / 2 : LANES;
      ideal = longint'((skip != 0 ? 0 : log_m * (count / 2) / lanes_used) +
                       scale_passes * ((count + LANES - 1) / LANES) + LANE_LATENCY);
      if (perf != 0) begin
        $display("perf: job %0d log_n %0d log_m %0d dif %0d pre %0d post %0d coset %0d %0d,", job,
                 log_n, log_m, dif, pre, post, coset_pre, coset_post,
                 " %0d cycles, ideal %0d, overhead %0d", cycles, ideal, cycles - ideal);
        if (cycles > ideal + perf_slack) begin
          errors++;
          $error("job %0d: %0d cycles, above %0d", job, cycles, ideal + perf_slack);
        end
      end

      dma_check(buffer[0], count, job, errors);
      checked++;
    end
    $fclose(file);

    errors += handshake_errors;
    if (errors != 0 || checked != jobs)
      $error("agen test failed: %0d errors, %0d of %0d jobs", errors, checked, jobs);
    else
      $display(
          "agen test passed: %0d jobs, LANES %0d, LOG_ONCHIP %0d, FIELD_W %0d",
          checked,
          LANES,
          LOG_ONCHIP,
          FIELD_W
      );
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
