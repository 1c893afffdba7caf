module bnt_msm_stream_tb
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned          FIELD_W        = 64,
    parameter logic [MSM_MAX_W-1:0] MODULUS        = 384'h3fffffffffffffc7,
    parameter logic [ SCALAR_W-1:0] SCALAR_MODULUS = 256'hfff1
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  localparam int unsigned WATCHDOG = 200000;
  localparam addr_t DESC_BASE = 64'h0000_0001_0000_0000;
  localparam addr_t RESULT_BASE = 64'h0000_0002_0000_0f00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned failures = 0;
  int unsigned checks = 0;
  int unsigned seed = 1;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  // AXI between the dma and the memory
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // dma clients
  logic desc_valid = 1'b0;
  logic desc_ready;
  addr_t desc_addr = '0;
  logic desc_rvalid;
  beat_t desc_data;
  logic [1:0] desc_resp;
  logic chunk_valid;
  logic chunk_ready;
  chunk_req_t chunk;
  logic beat_valid;
  chunk_beat_t beat;
  logic result_valid = 1'b0;
  logic result_ready;
  addr_t result_addr = '0;
  logic [3*FIELD_W-1:0] result = '0;
  logic result_done;
  logic [1:0] result_resp;
  logic status_valid = 1'b0;
  logic status_ready;
  addr_t status_addr = '0;
  beat_t status_data = '0;
  logic status_done;
  logic [1:0] status_resp;
  logic error_valid;
  axi_error_t error;
  logic reads_idle;
  logic writes_idle;

  // chunk requests from the loader, or from the bench to drive the dma alone
  bit dma_direct = 1'b0;
  logic direct_valid = 1'b0;
  chunk_req_t direct_chunk;
  logic dma_chunk_valid;
  chunk_req_t dma_chunk;
  logic loader_chunk_ready;
  logic loader_beat_valid;

  assign dma_chunk_valid = dma_direct ? direct_valid : chunk_valid;
  assign dma_chunk = dma_direct ? direct_chunk : chunk;
  assign loader_chunk_ready = !dma_direct && chunk_ready;
  assign loader_beat_valid = !dma_direct && beat_valid;

  // loader
  logic start = 1'b0;
  logic [MSM_N_W-1:0] start_n = '0;
  addr_t start_points = '0;
  addr_t start_scalars = '0;
  logic abort = 1'b0;
  logic item_valid;
  logic item_ready = 1'b0;
  logic [MSM_INDEX_W-1:0] item_index;
  logic [FIELD_W-1:0] item_x;
  logic [FIELD_W-1:0] item_y;
  logic item_inf;
  logic [SCALAR_W-1:0] item_scalar;
  logic bad_valid;
  logic [MSM_INDEX_W-1:0] bad_index;
  logic bad_point;
  logic bad_scalar;
  logic loader_done;
  logic loader_idle;

  bnt_msm_dma #(
      .FIELD_W(FIELD_W)
  ) u_dma (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (awlen),
      .o_axi_awsize  (awsize),
      .o_axi_awburst (awburst),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (awready),
      .o_axi_wdata   (wdata),
      .o_axi_wstrb   (wstrb),
      .o_axi_wlast   (wlast),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (wready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (bresp),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (arlen),
      .o_axi_arsize  (arsize),
      .o_axi_arburst (arburst),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (arready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (rdata),
      .i_axi_rresp   (rresp),
      .i_axi_rlast   (rlast),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_desc_valid  (desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc_addr   (desc_addr),
      .o_desc_rvalid (desc_rvalid),
      .o_desc_data   (desc_data),
      .o_desc_resp   (desc_resp),
      .i_chunk_valid (dma_chunk_valid),
      .o_chunk_ready (chunk_ready),
      .i_chunk       (dma_chunk),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_result_valid(result_valid),
      .o_result_ready(result_ready),
      .i_result_addr (result_addr),
      .i_result      (result),
      .o_result_done (result_done),
      .o_result_resp (result_resp),
      .i_status_valid(status_valid),
      .o_status_ready(status_ready),
      .i_status_addr (status_addr),
      .i_status_data (status_data),
      .o_status_done (status_done),
      .o_status_resp (status_resp),
      .o_error_valid (error_valid),
      .o_error       (error),
      .o_reads_idle  (reads_idle),
      .o_writes_idle (writes_idle)
  );

  bnt_msm_loader #(
      .FIELD_W       (FIELD_W),
      .MODULUS       (MODULUS),
      .SCALAR_MODULUS(SCALAR_MODULUS)
  ) u_loader (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_n          (start_n),
      .i_points     (start_points),
      .i_scalars    (start_scalars),
      .i_abort      (abort),
      .o_chunk_valid(chunk_valid),
      .i_chunk_ready(loader_chunk_ready),
      .o_chunk      (chunk),
      .i_beat_valid (loader_beat_valid),
      .i_beat       (beat),
      .o_valid      (item_valid),
      .i_ready      (item_ready),
      .o_index      (item_index),
      .o_x          (item_x),
      .o_y          (item_y),
      .o_inf        (item_inf),
      .o_scalar     (item_scalar),
      .o_bad_valid  (bad_valid),
      .o_bad_index  (bad_index),
      .o_bad_point  (bad_point),
      .o_bad_scalar (bad_scalar),
      .o_done       (loader_done),
      .o_idle       (loader_idle)
  );

  bnt_msm_stream_mem u_mem (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_axi_awid   (awid),
      .i_axi_awaddr (awaddr),
      .i_axi_awlen  (awlen),
      .i_axi_awsize (awsize),
      .i_axi_awburst(awburst),
      .i_axi_awvalid(awvalid),
      .o_axi_awready(awready),
      .i_axi_wdata  (wdata),
      .i_axi_wstrb  (wstrb),
      .i_axi_wlast  (wlast),
      .i_axi_wvalid (wvalid),
      .o_axi_wready (wready),
      .o_axi_bid    (bid),
      .o_axi_bresp  (bresp),
      .o_axi_bvalid (bvalid),
      .i_axi_bready (bready),
      .i_axi_arid   (arid),
      .i_axi_araddr (araddr),
      .i_axi_arlen  (arlen),
      .i_axi_arsize (arsize),
      .i_axi_arburst(arburst),
      .i_axi_arvalid(arvalid),
      .o_axi_arready(arready),
      .o_axi_rid    (rid),
      .o_axi_rdata  (rdata),
      .o_axi_rresp  (rresp),
      .o_axi_rlast  (rlast),
      .o_axi_rvalid (rvalid),
      .i_axi_rready (rready)
  );

  function automatic void fail(string what);
    failures++;
    $display("FAIL cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endfunction

  // random values from the memory's generator
  function automatic logic [MSM_MAX_W-1:0] random_wide();
    logic [MSM_MAX_W-1:0] value;
    for (int k = 0; k < MSM_MAX_W / 32; k++) value[k*32+:32] = u_mem.random_word();
    return value;
  endfunction

  function automatic int unsigned bit_length(logic [MSM_MAX_W-1:0] value);
    for (int k = MSM_MAX_W - 1; k >= 0; k--) if (value[k]) return k + 1;
    return 0;
  endfunction

  function automatic logic [MSM_MAX_W-1:0] random_below(logic [MSM_MAX_W-1:0] limit);
    logic [MSM_MAX_W-1:0] value;
    logic [MSM_MAX_W-1:0] mask = (MSM_MAX_W'(1) << bit_length(limit)) - 1;
    do value = random_wide() & mask; while (value >= limit);
    return value;
  endfunction

  function automatic int unsigned random_int(int unsigned bound);
    return u_mem.random_word() % bound;
  endfunction

  // the job image, and what each item must look like
  int unsigned job_n;
  addr_t job_points;
  addr_t job_scalars;

  function automatic beat_t point_beat(int unsigned index, int unsigned half);
    return u_mem.peek(job_points + addr_t'(index) * POINT_BYTES + addr_t'(half * 64));
  endfunction

  function automatic logic [SCALAR_W-1:0] scalar_of(int unsigned index);
    beat_t b = u_mem.peek(job_scalars + addr_t'(index / 2) * 64);
    return b[(index%2)*SCALAR_W+:SCALAR_W];
  endfunction

  function automatic beat_t field_mask();
    return (beat_t'(1) << FIELD_W) - 1;
  endfunction

  // the canonical rules, on the memory image
  function automatic void item_faults(int unsigned index, output bit point_bad,
                                      output bit scalar_bad);
    beat_t b0 = point_beat(index, 0);
    beat_t b1 = point_beat(index, 1);
    beat_t x = b0 & field_mask();
    beat_t y = b1 & field_mask();
    bit inf = b0[POINT_INF_BIT];
    beat_t rest0 = b0 & ~field_mask();
    beat_t rest1 = b1 & ~field_mask();
    rest0[POINT_INF_BIT] = 1'b0;
    point_bad = x >= beat_t'(MODULUS) || y >= beat_t'(MODULUS) || rest0 != '0 || rest1 != '0 ||
        (inf && (x != '0 || y != '0));
    scalar_bad = scalar_of(index) >= SCALAR_MODULUS;
  endfunction

  function automatic int first_fault(output bit point_bad, output bit scalar_bad);
    for (int unsigned i = 0; i < job_n; i++) begin
      item_faults(i, point_bad, scalar_bad);
      if (point_bad || scalar_bad) return i;
    end
    return -1;
  endfunction

  task automatic build_job(int unsigned n, addr_t points, addr_t scalars, bit odd_garbage);
    job_n = n;
    job_points = points;
    job_scalars = scalars;
    for (int unsigned i = 0; i < n; i++) begin
      beat_t b0 = '0;
      beat_t b1 = '0;
      logic [SCALAR_W-1:0] s;
      beat_t sb;
      int unsigned kind = random_int(16);
      if (kind == 0) begin
        b0[POINT_INF_BIT] = 1'b1;
      end else begin
        b0[FIELD_W-1:0] = kind == 1 ? MODULUS[FIELD_W-1:0] - 1 : FIELD_W'(random_below(MODULUS));
        b1[FIELD_W-1:0] = kind == 2 ? MODULUS[FIELD_W-1:0] - 1 : FIELD_W'(random_below(MODULUS));
      end
      u_mem.poke(points + addr_t'(i) * POINT_BYTES, b0);
      u_mem.poke(points + addr_t'(i) * POINT_BYTES + 64, b1);
      case (random_int(8))
        0: s = '0;
        1: s = SCALAR_MODULUS - 1;
        default: s = SCALAR_W'(random_below(MSM_MAX_W'(SCALAR_MODULUS)));
      endcase
      sb = u_mem.peek(scalars + addr_t'(i / 2) * 64);
      sb[(i%2)*SCALAR_W+:SCALAR_W] = s;
      u_mem.poke(scalars + addr_t'(i / 2) * 64, sb);
    end
    if (n % 2 == 1) begin
      beat_t sb = u_mem.peek(scalars + addr_t'(n / 2) * 64);
      sb[AXI_DATA_W-1:SCALAR_W] = odd_garbage ? '1 : '0;
      u_mem.poke(scalars + addr_t'(n / 2) * 64, sb);
    end
  endtask

  // non-canonical items, one kind each
  localparam int unsigned FAULT_KINDS = 9;

  task automatic plant_fault(int unsigned index, int unsigned kind);
    addr_t p = job_points + addr_t'(index) * POINT_BYTES;
    beat_t b0 = u_mem.peek(p);
    beat_t b1 = u_mem.peek(p + 64);
    addr_t s_addr = job_scalars + addr_t'(index / 2) * 64;
    beat_t sb = u_mem.peek(s_addr);
    case (kind)
      0: sb[(index%2)*SCALAR_W+:SCALAR_W] = SCALAR_MODULUS;
      1: sb[(index%2)*SCALAR_W+:SCALAR_W] = '1;
      2: b0[FIELD_W-1:0] = MODULUS[FIELD_W-1:0];
      3: b1[FIELD_W-1:0] = MODULUS[FIELD_W-1:0] + FIELD_W'(random_int(3));
      4: b0[FIELD_W+random_int(AXI_DATA_W-FIELD_W)] = 1'b1;
      5: b1[FIELD_W+random_int(AXI_DATA_W-FIELD_W)] = 1'b1;
      6: begin
        b0 = '0;
        b0[POINT_INF_BIT] = 1'b1;
        b0[random_int(FIELD_W)] = 1'b1;
        b1 = '0;
      end
      7: begin
        b0 = '0;
        b0[POINT_INF_BIT] = 1'b1;
        b1 = '0;
        b1[random_int(FIELD_W)] = 1'b1;
      end
      default: begin
        b1[AXI_DATA_W-1] = 1'b1;
        sb[(index%2)*SCALAR_W+:SCALAR_W] = SCALAR_MODULUS + 256'(random_int(100));
      end
    endcase
    if (kind == 4 && b0[POINT_INF_BIT] && b0[FIELD_W-1:0] == '0 && b1[FIELD_W-1:0] == '0) begin
      b0[POINT_INF_BIT+1] = 1'b1;
    end
    u_mem.poke(p, b0);
    u_mem.poke(p + 64, b1);
    u_mem.poke(s_addr, sb);
  endtask

  // item sink with random stalls, checking every item against the image
  int unsigned sink_stall_pct = 0;
  bit sink_hold = 1'b0;
  int unsigned released = 0;
  longint unsigned last_release = 0;

  always @(posedge clk) begin
    if (rst_n && item_valid && item_ready) begin
      beat_t b0;
      beat_t b1;
      b0 = point_beat(released, 0);
      b1 = point_beat(released, 1);
      check(item_index == MSM_INDEX_W'(released), $sformatf(
            "item %0d released as index %0d", released, item_index));
      check(item_x == b0[FIELD_W-1:0] && item_y == b1[FIELD_W-1:0] &&
            item_inf == b0[POINT_INF_BIT] && item_scalar == scalar_of(released), $sformatf(
            "item %0d: x %h y %h inf %0d scalar %h, expected %h %h %0d %h", released, item_x,
            item_y, item_inf, item_scalar, b0[FIELD_W-1:0], b1[FIELD_W-1:0], b0[POINT_INF_BIT],
            scalar_of(released)));
      released++;
      last_release = cycle;
    end
    item_ready <= !sink_hold && !(sink_stall_pct != 0 && random_int(100) < sink_stall_pct);
  end

  // a fault stays with its pass, and no pass begins with one shown
  always @(posedge clk) begin
    if (rst_n && start && (bad_valid || loader_done)) begin
      check(1'b0, $sformatf("pass starts with fault %0d or done %0d shown", bad_valid,
                            loader_done));
    end
  end

  // errors reported by the dma in this pass
  axi_error_t errors[$];

  always @(posedge clk) begin
    if (rst_n && error_valid) errors.push_back(error);
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic start_pass(int unsigned n, addr_t points, addr_t scalars);
    released = 0;
    errors.delete();
    u_mem.error_addrs.delete();
    @(posedge clk);
    start <= 1'b1;
    start_n <= MSM_N_W'(n);
    start_points <= points;
    start_scalars <= scalars;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
  endtask

  task automatic pulse_abort();
    @(posedge clk);
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  task automatic wait_idle(string what);
    longint unsigned limit = cycle + WATCHDOG;
    while (!(loader_idle && reads_idle) && cycle < limit) @(posedge clk);
    check(loader_idle && reads_idle, $sformatf("%s: loader or reads not idle", what));
  endtask

  // a pass that must end with every item released
  task automatic clean_pass(string name, int unsigned n, addr_t points, addr_t scalars,
                            output longint unsigned cycles);
    longint unsigned begin_cycle;
    longint unsigned limit;
    begin_cycle = cycle;
    start_pass(n, points, scalars);
    limit = cycle + WATCHDOG;
    while (!loader_done && !bad_valid && errors.size() == 0 && cycle < limit) @(posedge clk);
    cycles = cycle - begin_cycle;
    check(loader_done, $sformatf("%s: pass of %0d items did not finish", name, n));
    check(!bad_valid && errors.size() == 0, $sformatf(
          "%s: unexpected fault (%0d at %0d) or error (%0d)", name, bad_valid, bad_index,
          errors.size()));
    check(released == n, $sformatf("%s: %0d of %0d items released", name, released, n));
    wait_idle(name);
    $display("pass %s: %0d items in %0d cycles", name, n, cycles);
  endtask

  // a pass with non-canonical items, which must stop at the lowest one
  task automatic fault_pass(string name, int unsigned n, addr_t points, addr_t scalars);
    longint unsigned limit;
    bit expect_point;
    bit expect_scalar;
    int expect_index = first_fault(expect_point, expect_scalar);
    start_pass(n, points, scalars);
    limit = cycle + WATCHDOG;
    while (!bad_valid && !loader_done && cycle < limit) @(posedge clk);
    check(bad_valid, $sformatf("%s: no fault reported", name));
    check(int'(bad_index) == expect_index && bad_point == expect_point &&
          bad_scalar == expect_scalar, $sformatf(
          "%s: fault at %0d point %0d scalar %0d, expected %0d point %0d scalar %0d", name,
          bad_index, bad_point, bad_scalar, expect_index, expect_point, expect_scalar));
    // every earlier item still leaves, and nothing after it
    limit = cycle + 2000;
    while (released < expect_index && cycle < limit) @(posedge clk);
    wait_cycles(50);
    check(released == expect_index, $sformatf(
          "%s: %0d items released before the fault at %0d", name, released, expect_index));
    pulse_abort();
    wait_idle(name);
    $display("pass %s: fault at %0d found", name, bad_index);
  endtask

  // Requests made by the bench: one per slot and kind at a time, each beat checked against
  // the memory at its offset from the request's address.
  localparam int unsigned TAGS = 2 * CHUNK_SLOTS;
  int unsigned direct_left = 0;
  int unsigned direct_beats = 0;
  int unsigned pool_empty_cycles = 0;
  bit tag_busy[TAGS];
  addr_t tag_addr[TAGS];
  int unsigned tag_beats[TAGS];
  int unsigned tag_seen[TAGS];
  bit tag_offsets[TAGS][CHUNK_POINT_BEATS];

  always @(posedge clk) begin
    if (!rst_n) begin
      direct_valid <= 1'b0;
      foreach (tag_busy[t]) tag_busy[t] = 1'b0;
    end else if (dma_direct) begin
      if (beat_valid) begin
        int unsigned t;
        t = {beat.slot, beat.kind};
        if (!tag_busy[t] || int'(beat.beat) >= tag_beats[t] || tag_offsets[t][beat.beat]) begin
          check(1'b0, $sformatf("beat %0d of slot %0d kind %0d not expected", beat.beat,
                                beat.slot, beat.kind));
        end else begin
          check(beat.data == u_mem.peek(tag_addr[t] + addr_t'(beat.beat) * 64) && !beat.error,
                $sformatf("beat %0d of the request at %h", beat.beat, tag_addr[t]));
          tag_offsets[t][beat.beat] = 1'b1;
          tag_seen[t]++;
          direct_beats++;
          if (tag_seen[t] == tag_beats[t]) tag_busy[t] = 1'b0;
        end
      end
      if (u_dma.id_free_r == '0) pool_empty_cycles++;
      if (!direct_valid || chunk_ready) begin
        int unsigned t;
        t = random_int(TAGS);
        if (direct_left > 0 && !tag_busy[t]) begin
          chunk_req_t request;
          int unsigned to_page;
          // most requests end past their page, so that they take two ids
          to_page = 1 + random_int(CHUNK_POINT_BEATS - 1);
          request.addr = 64'h0000_0005_0000_0000 + addr_t'(random_int(64)) * 4096 +
              addr_t'(4096 - 64 * to_page);
          request.beats = (CHUNK_BEAT_W + 1)'(random_int(8) == 0 ? 1 + random_int(to_page) :
                                                to_page + 1 + random_int(CHUNK_POINT_BEATS - to_page));
          request.slot = t[CHUNK_SLOT_W:1];
          request.kind = chunk_kind_e'(t[0]);
          direct_chunk <= request;
          direct_valid <= 1'b1;
          tag_busy[t] = 1'b1;
          tag_addr[t] = request.addr;
          tag_beats[t] = int'(request.beats);
          tag_seen[t] = 0;
          foreach (tag_offsets[t][k]) tag_offsets[t][k] = 1'b0;
          direct_left--;
        end else begin
          direct_valid <= 1'b0;
        end
      end
    end
  end

  task automatic direct_requests(int unsigned count);
    longint unsigned limit;
    bit busy;
    for (int unsigned page = 0; page < 65; page++) begin
      for (int unsigned k = 0; k < 64; k++) begin
        u_mem.poke(64'h0000_0005_0000_0000 + addr_t'(page) * 4096 + addr_t'(k) * 64,
                   u_mem.random_beat());
      end
    end
    direct_beats = 0;
    pool_empty_cycles = 0;
    @(posedge clk);
    dma_direct = 1'b1;
    direct_left = count;
    limit = cycle + WATCHDOG;
    do begin
      @(posedge clk);
      busy = direct_left > 0 || direct_valid;
      foreach (tag_busy[t]) busy |= tag_busy[t];
    end while (busy && cycle < limit);
    wait_cycles(4);
    check(!busy && reads_idle, "dma requests from the bench did not finish");
    check(pool_empty_cycles > 0, "the read id pool never ran empty");
    dma_direct = 1'b0;
    $display("dma alone: %0d requests, %0d beats, pool empty in %0d cycles", count, direct_beats,
             pool_empty_cycles);
  endtask

  // requests to the dma drop their valid in the cycle they are taken
  always @(posedge clk) begin
    if (desc_valid && desc_ready) desc_valid <= 1'b0;
    if (result_valid && result_ready) result_valid <= 1'b0;
    if (status_valid && status_ready) status_valid <= 1'b0;
  end

  // descriptor fetch, result write and status write through the dma alone
  task automatic write_checks();
    int unsigned fetches = u_mem.desc_fetches;
    beat_t desc;
    beat_t old_beat;
    beat_t new_beat;
    beat_t expected;
    logic [3*FIELD_W-1:0] value;
    longint unsigned limit;

    desc = u_mem.random_beat();
    u_mem.poke(DESC_BASE + 64 * 3, desc);
    @(posedge clk);
    desc_valid <= 1'b1;
    desc_addr <= DESC_BASE + 64 * 3;
    @(posedge clk);
    while (desc_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!desc_rvalid && cycle < limit) @(posedge clk);
    check(desc_rvalid && desc_data == desc && desc_resp == AXI_RESP_OKAY, "descriptor fetch");

    for (int k = 0; k < 3; k++) value[k*FIELD_W+:FIELD_W] = FIELD_W'(random_below(MODULUS));
    for (int k = 0; k < 3; k++) u_mem.poke(RESULT_BASE + 64 * k, '1);
    @(posedge clk);
    result_valid <= 1'b1;
    result_addr <= RESULT_BASE;
    result <= value;
    @(posedge clk);
    while (result_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!result_done && cycle < limit) @(posedge clk);
    check(result_done && result_resp == AXI_RESP_OKAY, "result write response");
    for (int k = 0; k < 3; k++) begin
      check(u_mem.peek(RESULT_BASE + 64 * k) == beat_t'(value[k*FIELD_W+:FIELD_W]), $sformatf(
            "result beat %0d", k));
    end
    check(u_mem.peek(RESULT_BASE + 64 * 3) == '0, "result burst length");

    old_beat = u_mem.random_beat();
    u_mem.poke(DESC_BASE + 64 * 5, old_beat);
    @(posedge clk);
    status_valid <= 1'b1;
    status_addr <= DESC_BASE + 64 * 5;
    status_data <= u_mem.random_beat();
    @(posedge clk);
    while (status_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!status_done && cycle < limit) @(posedge clk);
    check(status_done && status_resp == AXI_RESP_OKAY, "status write response");
    new_beat = u_mem.peek(DESC_BASE + 64 * 5);
    expected = old_beat;
    for (int b = 4; b < 20; b++) expected[b*8+:8] = status_data[b*8+:8];
    check(new_beat == expected, "status write strobes");

    // error responses on each kind of transfer
    u_mem.add_error(RESULT_BASE, RESULT_BASE + 191, 1'b1, AXI_RESP_SLVERR);
    u_mem.add_error(DESC_BASE + 64 * 5, DESC_BASE + 64 * 5 + 63, 1'b1, AXI_RESP_DECERR);
    u_mem.add_error(DESC_BASE + 64 * 7, DESC_BASE + 64 * 7 + 63, 1'b0, AXI_RESP_SLVERR);
    @(posedge clk);
    result_valid <= 1'b1;
    @(posedge clk);
    while (result_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!result_done && cycle < limit) @(posedge clk);
    check(result_done && result_resp == AXI_RESP_SLVERR, "result write error response");
    @(posedge clk);
    status_valid <= 1'b1;
    @(posedge clk);
    while (status_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!status_done && cycle < limit) @(posedge clk);
    check(status_done && status_resp == AXI_RESP_DECERR, "status write error response");
    @(posedge clk);
    desc_valid <= 1'b1;
    desc_addr <= DESC_BASE + 64 * 7;
    @(posedge clk);
    while (desc_valid) @(posedge clk);
    limit = cycle + 1000;
    while (!desc_rvalid && cycle < limit) @(posedge clk);
    check(desc_rvalid && desc_resp == AXI_RESP_SLVERR, "descriptor fetch error response");
    u_mem.clear_errors();
    wait_cycles(5);
    check(writes_idle && reads_idle, "dma idle after the writes");
    check(u_mem.desc_fetches == fetches + 2 && u_mem.write_bursts == 4, $sformatf(
          "%0d descriptor fetches and %0d write bursts for 2 and 4 requests", u_mem.desc_fetches - fetches,
          u_mem.write_bursts));
    $display("writes: descriptor, result and status checked");
  endtask

  task automatic reset_block(int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    start <= 1'b0;
    abort <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // job layouts: points and scalars that cross 4 KiB inside a chunk
  localparam addr_t POINTS_A = 64'h0000_0000_1000_0f80;
  localparam addr_t SCALARS_A = 64'h0000_0000_2000_0fc0;
  localparam addr_t POINTS_B = 64'h0000_0003_ffff_f800;
  localparam addr_t SCALARS_B = 64'h0000_0004_0001_0fc0;

  initial begin
    longint unsigned cycles;
    longint unsigned limit;
    int unsigned fault_index;
    int unsigned rate_n;
    int unsigned fetches;
    real rate;
    static int unsigned sizes[6] = '{1, 15, 16, 17, 33, 300};
    void'($value$plusargs("seed=%d", seed));
    u_mem.configure(150, 20, 20, seed);
    sink_stall_pct = 20;
    reset_block(4);
    wait_cycles(2);

    // sizes, with odd n reading the upper half of the last scalar beat
    foreach (sizes[k]) begin
      build_job(sizes[k], POINTS_A, SCALARS_A, 1'b1);
      clean_pass($sformatf("n%0d", sizes[k]), sizes[k], POINTS_A, SCALARS_A, cycles);
    end
    build_job(129, POINTS_B, SCALARS_B, 1'b1);
    clean_pass("n129_high", 129, POINTS_B, SCALARS_B, cycles);
    clean_pass("n129_again", 129, POINTS_B, SCALARS_B, cycles);
    check(u_mem.interleaved > 0 && u_mem.reordered > 0 && u_mem.page_splits > 0,
          $sformatf("memory traffic: %0d interleaved, %0d reordered, %0d page starts",
                    u_mem.interleaved, u_mem.reordered, u_mem.page_splits));

    // each kind of non-canonical item, the lowest of two reported
    for (int unsigned kind = 0; kind < FAULT_KINDS; kind++) begin
      build_job(70, POINTS_A, SCALARS_A, 1'b1);
      fault_index = 3 + random_int(50);
      plant_fault(fault_index, kind);
      plant_fault(fault_index + 1 + random_int(15), random_int(FAULT_KINDS));
      fault_pass($sformatf("fault%0d", kind), 70, POINTS_A, SCALARS_A);
    end
    build_job(20, POINTS_A, SCALARS_A, 1'b0);
    plant_fault(0, 2);
    plant_fault(0, 1);
    fault_pass("fault_both_first", 20, POINTS_A, SCALARS_A);
    build_job(17, POINTS_A, SCALARS_A, 1'b0);
    plant_fault(16, 5);
    fault_pass("fault_last", 17, POINTS_A, SCALARS_A);
    build_job(40, POINTS_A, SCALARS_A, 1'b1);
    clean_pass("after_faults", 40, POINTS_A, SCALARS_A, cycles);

    // read errors: reported with their burst's start, reads drain, no item from the failing burst
    build_job(200, POINTS_A, SCALARS_A, 1'b0);
    for (int round = 0; round < 4; round++) begin
      addr_t lo;
      lo = round[0] ? POINTS_A + addr_t'(random_int(200)) * POINT_BYTES :
          SCALARS_A + addr_t'(random_int(100)) * 64;
      u_mem.clear_errors();
      u_mem.add_error(lo, lo + 63, 1'b0, round[1] ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
      start_pass(200, POINTS_A, SCALARS_A);
      limit = cycle + WATCHDOG;
      while (errors.size() == 0 && cycle < limit) @(posedge clk);
      check(errors.size() > 0, "read error not reported");
      wait_cycles(random_int(30));
      pulse_abort();
      wait_idle("read error");
      check(errors.size() > 0 && u_mem.error_addrs.size() > 0 &&
            errors[0].addr == u_mem.error_addrs[0] && !errors[0].write &&
            errors[0].resp == (round[1] ? AXI_RESP_DECERR : AXI_RESP_SLVERR), $sformatf(
            "read error at %h reported as %h", lo, errors.size() > 0 ? errors[0].addr : '0));
      foreach (u_mem.error_addrs[e]) begin
        bit found;
        found = 1'b0;
        foreach (errors[r]) if (errors[r].addr == u_mem.error_addrs[e]) found = 1'b1;
        check(found, $sformatf("error burst at %h not reported", u_mem.error_addrs[e]));
      end
      check(!bad_valid, "read error reported as a non-canonical item");
      if (round[0]) begin
        check(released <= int'((lo - POINTS_A) / POINT_BYTES), $sformatf(
              "item %0d of a failing burst released", released));
      end else begin
        check(released <= int'((lo - SCALARS_A) / 64) * 2, $sformatf(
              "item %0d of a failing burst released", released));
      end
      $display("pass read_error%0d: error at %h, start %h, %0d items released", round, lo,
               errors[0].addr, released);
    end
    u_mem.clear_errors();
    clean_pass("after_errors", 200, POINTS_A, SCALARS_A, cycles);

    // abort at random points, with the next pass complete
    for (int round = 0; round < 3; round++) begin
      start_pass(300, POINTS_A, SCALARS_A);
      wait_cycles(50 + random_int(900));
      pulse_abort();
      wait_idle("abort");
      $display("pass abort%0d: aborted after %0d items", round, released);
      clean_pass("after_abort", 300, POINTS_A, SCALARS_A, cycles);
    end

    // reset in mid-traffic, memory reset with the block
    build_job(300, POINTS_B, SCALARS_B, 1'b1);
    start_pass(300, POINTS_B, SCALARS_B);
    wait_cycles(300 + random_int(200));
    reset_block(3);
    check(loader_idle, "loader idle after reset");
    clean_pass("after_reset", 300, POINTS_B, SCALARS_B, cycles);

    // a descriptor fetch and a pass asked for in the first cycle after reset
    start_pass(300, POINTS_B, SCALARS_B);
    wait_cycles(100 + random_int(300));
    fetches = u_mem.desc_fetches;
    u_mem.poke(DESC_BASE + 64 * 9, u_mem.random_beat());
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    desc_valid <= 1'b1;
    desc_addr <= DESC_BASE + 64 * 9;
    released = 0;
    errors.delete();
    start <= 1'b1;
    start_n <= MSM_N_W'(300);
    start_points <= POINTS_B;
    start_scalars <= SCALARS_B;
    @(posedge clk);
    start <= 1'b0;
    limit = cycle + WATCHDOG;
    while (!(loader_done && !desc_valid) && cycle < limit) @(posedge clk);
    check(loader_done && released == 300 && !bad_valid && errors.size() == 0,
          "pass started in the first cycle after reset");
    check(u_mem.desc_fetches == fetches + 1,
          "descriptor fetch asked for in the first cycle after reset");
    wait_idle("first cycle after reset");
    $display("pass first_cycle: %0d items, descriptor fetch taken", released);

    // the dma alone, with its read id pool run dry under a long latency
    u_mem.configure(1000, 20, 20, seed + 7);
    direct_requests(400);
    u_mem.configure(150, 20, 20, seed);

    // descriptor, result and status writes
    write_checks();

    // release rate while streaming, sink always ready, with a memory that serves the oldest due
    // burst first and with one that picks among the due bursts at random
    sink_stall_pct = 0;
    rate_n = 1024;
    build_job(rate_n, POINTS_A, SCALARS_A, 1'b0);
    u_mem.oldest_first = 1'b1;
    clean_pass("rate_stream", rate_n, POINTS_A, SCALARS_A, cycles);
    u_mem.oldest_first = 1'b0;
    rate = real'(rate_n) / real'(cycles);
    $display("perf: streaming release %0.3f points per cycle (%0d points in %0d cycles)", rate,
             rate_n, cycles);
    check(rate >= 0.25, "streaming release below one point every four cycles");
    clean_pass("rate_random_order", rate_n, POINTS_A, SCALARS_A, cycles);
    $display("perf: streaming release %0.3f points per cycle with bursts served in random order",
             real'(rate_n) / real'(cycles));

    // release rate from full slots, the sink held until every slot has arrived
    sink_hold = 1'b1;
    start_pass(CHUNK_SLOTS * CHUNK_POINTS, POINTS_A, SCALARS_A);
    limit = cycle + WATCHDOG;
    while (!reads_idle && cycle < limit) @(posedge clk);
    wait_cycles(20);
    while (!reads_idle && cycle < limit) @(posedge clk);
    wait_cycles(10);
    cycles = cycle;
    sink_hold = 1'b0;
    limit = cycle + WATCHDOG;
    while (!loader_done && cycle < limit) @(posedge clk);
    cycles = last_release - cycles;
    $display("perf: buffered release %0d points in %0d cycles", released, cycles);
    check(released == CHUNK_SLOTS * CHUNK_POINTS && cycles <= CHUNK_SLOTS * CHUNK_POINTS + 4,
          "buffered release slower than one point a cycle");
    wait_idle("buffered");

    wait_cycles(20);
    check(u_mem.protocol_errors == 0, $sformatf("%0d protocol errors", u_mem.protocol_errors));
    check(u_mem.max_outstanding <= 32, "outstanding reads");
    $display("memory: %0d bursts, at most %0d outstanding, %0d interleaved beats", u_mem.bursts,
             u_mem.max_outstanding, u_mem.interleaved);
    if (failures == 0 && checks > 0) $display("stream test passed, %0d checks", checks);
    else $display("stream test FAILED, %0d of %0d checks", failures, checks);
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("stream test FAILED: watchdog");
    $finish;
  end

endmodule
