module bnt_twiddle_tb;
  import bnt_pkg::*;

  parameter int unsigned LANES = 4;
  parameter int unsigned LOG_ONCHIP = 12;
  parameter int unsigned FIELD_W = 256;
  parameter logic [255:0] MODULUS = BLS_P;

  localparam int unsigned ENTRIES = 1 << LOG_ONCHIP;
  localparam int unsigned MAX_CASES = 96;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned BUILD_LIMIT = 4 * ENTRIES + 2000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned MAX_BATCHES = 64;
  localparam int unsigned COLUMN_W = LOG_ONCHIP - TILE_LOG_W;
  localparam int unsigned IDLE_LIMIT = bnt_twiddle_pkg::TW_DEP_GAP + 8;
  localparam int unsigned CANCEL_DELAY = 30;
  localparam int unsigned LATE_CYCLES = 2 * ENTRIES + 300;
  // a batch table of a 2^12-entry buffer is due within this many cycles of its start
  localparam int unsigned BATCH_BUDGET = 4400;
  // stage tables of a 2^12-point job are due within this many cycles, set by the make recipe
  parameter int unsigned STAGE_BUDGET = 0;

  // when a stream is cancelled
  localparam int unsigned CANCEL_NONE = 0;
  localparam int unsigned CANCEL_STAGES = 1;
  localparam int unsigned CANCEL_BUILD = 2;
  localparam int unsigned CANCEL_READY = 3;

  logic clk;
  logic rst_n;

  tw_req_t req;
  logic req_valid;
  logic req_ready;
  logic done_valid;
  logic [JOB_ID_W-1:0] done_slot;
  logic done_bad_root;
  logic [LANES-1:0] rd_valid;
  logic rd_buf;
  logic [LANES-1:0][LOG_ONCHIP-1:0] rd_addr;
  logic [LANES-1:0][FIELD_W-1:0] rd_data;
  logic dwr_valid;
  logic dwr_buf;
  logic [1:0][LOG_ONCHIP-1:0] dwr_addr;
  logic [1:0][FIELD_W-1:0] dwr_data;
  logic factor_ready;
  logic factor_used;
  logic cancel;

  // cases from the model
  logic [31:0] count_mem[1];
  logic [31:0] control_mem[MAX_CASES];
  logic [255:0] root_mem[MAX_CASES];
  logic [255:0] start_mem[MAX_CASES];
  logic [255:0] step_mem[MAX_CASES];
  logic [255:0] stage_mem[MAX_CASES*ENTRIES];
  logic [255:0] factor_mem[MAX_CASES*ENTRIES];
  logic [31:0] stream_mem[MAX_CASES];
  logic [31:0] batch_base_mem[MAX_CASES];
  logic [255:0] batch_mem[MAX_BATCHES*ENTRIES];

  // what each buffer must hold
  logic [FIELD_W-1:0] expect_data[2][ENTRIES];
  bit expect_known[2][ENTRIES];

  longint unsigned cycle;
  int unsigned compared;
  int unsigned compared_in[2];
  int unsigned mismatches;
  int unsigned done_count;
  int unsigned passed;
  int unsigned failed;

  // stream monitor, sampled on the falling edge
  bit stream_open;
  bit ready_q;
  longint unsigned done_cycle;
  longint unsigned used_cycle;
  longint unsigned ready_cycle;
  int unsigned ready_while_open;
  int unsigned stray_factor_ready;
  int unsigned batch_count;
  longint unsigned batch_cycles_min;
  longint unsigned batch_cycles_max;
  int unsigned coset_batch_count;
  longint unsigned coset_cycles_min;
  longint unsigned coset_cycles_max;
  int unsigned stage_build_count;
  longint unsigned stage_cycles_min;
  longint unsigned stage_cycles_max;

  // read checks, two cycles deep
  typedef struct {
    logic [LANES-1:0] valid;
    logic buf_sel;
    logic [LANES-1:0][LOG_ONCHIP-1:0] addr;
  } read_t;
  read_t read_stage1;
  read_t read_stage2;

  bnt_twiddle #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_req          (req),
      .i_req_valid    (req_valid),
      .o_req_ready    (req_ready),
      .o_done_valid   (done_valid),
      .o_done_slot    (done_slot),
      .o_done_bad_root(done_bad_root),
      .o_factor_ready (factor_ready),
      .i_factor_used  (factor_used),
      .i_cancel       (cancel),
      .i_rd_valid     (rd_valid),
      .i_rd_buf       (rd_buf),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (rd_data),
      .i_dwr_valid    (dwr_valid),
      .i_dwr_buf      (dwr_buf),
      .i_dwr_addr     (dwr_addr),
      .i_dwr_data     (dwr_data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && done_valid) done_count++;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (done_valid) done_cycle = cycle;
      if (factor_used) used_cycle = cycle;
      if (factor_ready && !ready_q) ready_cycle = cycle;
      if (stream_open && req_ready) ready_while_open++;
      if (factor_ready && !stream_open) stray_factor_ready++;
    end
    ready_q = rst_n && factor_ready;
  end

  // read monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (read_stage2.valid[lane]
            && expect_known[read_stage2.buf_sel][read_stage2.addr[lane]]) begin
          compared++;
          compared_in[read_stage2.buf_sel]++;
          if (rd_data[lane] !== expect_data[read_stage2.buf_sel][read_stage2.addr[lane]]) begin
            mismatches++;
            if (mismatches <= REPORT_LIMIT) begin
              $display("twiddle: cycle %0d: lane %0d buffer %0d entry %0d read %0h, expected %0h",
                       cycle, lane, read_stage2.buf_sel, read_stage2.addr[lane], rd_data[lane],
                       expect_data[read_stage2.buf_sel][read_stage2.addr[lane]]);
            end
          end
        end
      end
    end
    read_stage2 <= read_stage1;
    read_stage1 <= '{valid: rst_n ? rd_valid : '0, buf_sel: rd_buf, addr: rd_addr};
  end

  task automatic idle_ports();
    req_valid <= 1'b0;
    req <= '0;
    rd_valid <= '0;
    rd_buf <= 1'b0;
    rd_addr <= '0;
    dwr_valid <= 1'b0;
    dwr_buf <= 1'b0;
    dwr_addr <= '0;
    dwr_data <= '0;
    factor_used <= 1'b0;
    cancel <= 1'b0;
  endtask

  function automatic logic [FIELD_W-1:0] random_word();
    logic [FIELD_W-1:0] word;
    word = '0;
    for (int bit_index = 0; bit_index < FIELD_W; bit_index += 32) begin
      word = (word << 32) | FIELD_W'($urandom());
    end
    return word;
  endfunction

  // one dma beat of two entries, which differ in bit 0 and so sit in two banks
  task automatic dma_write(input bit buffer, input int unsigned entry);
    logic [FIELD_W-1:0] word;
    dwr_valid <= 1'b1;
    dwr_buf   <= buffer;
    for (int port = 0; port < 2; port++) begin
      word = random_word();
      dwr_addr[port] <= LOG_ONCHIP'(entry + port);
      dwr_data[port] <= word;
      expect_data[buffer][entry+port]  = word;
      expect_known[buffer][entry+port] = 1'b1;
    end
  endtask

  task automatic scribble(input bit buffer);
    for (int unsigned entry = 0; entry < ENTRIES; entry += 2) begin
      @(posedge clk);
      dma_write(buffer, entry);
    end
    @(posedge clk);
    dwr_valid <= 1'b0;
  endtask

  // a request must be taken within the watchdog
  task automatic wait_accept();
    longint unsigned start_cycle;
    start_cycle = cycle;
    do @(posedge clk); while (!req_ready && cycle - start_cycle < 64'(BUILD_LIMIT));
    if (!req_ready) begin
      $display("twiddle: request not taken within %0d cycles", BUILD_LIMIT);
      failed++;
      $error("twiddle: request watchdog");
      $finish;
    end
  endtask

  // One group of reads. Lanes read an aligned run of entries, which sit in distinct banks. In the
  // mixed pattern some lanes idle and some repeat the entry of lane 0.
  task automatic read_group(input bit buffer, input int unsigned base, input bit mixed);
    @(posedge clk);
    rd_buf <= buffer;
    for (int lane = 0; lane < LANES; lane++) begin
      rd_valid[lane] <= mixed ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (mixed && lane != 0 && $urandom_range(0, 3) == 0) rd_addr[lane] <= LOG_ONCHIP'(base);
      else rd_addr[lane] <= LOG_ONCHIP'(base + lane);
    end
  endtask

  // Entries are read from the top down, so the first reads of a batch table find the
  // transform written last.
  task automatic read_buffer(input bit buffer, input bit mixed, input bit descending = 1'b0);
    for (int unsigned group = 0; group < ENTRIES / LANES; group++) begin
      read_group(buffer, LANES * (descending ? ENTRIES / LANES - 1 - group : group), mixed);
    end
    @(posedge clk);
    rd_valid <= '0;
    repeat (TW_RD_LATENCY + 1) @(posedge clk);
  endtask

  // random reads of the other buffer while a table is built
  task automatic read_other(input bit buffer);
    int unsigned base;
    base = $urandom_range(0, ENTRIES / LANES - 1) * LANES;
    rd_buf <= buffer;
    for (int lane = 0; lane < LANES; lane++) begin
      rd_valid[lane] <= 1'($urandom_range(0, 1));
      rd_addr[lane]  <= LOG_ONCHIP'(base + lane);
    end
  endtask

  function automatic tw_req_t request_of(input int unsigned index);
    logic [31:0] control;
    logic [31:0] stream;
    tw_req_t request;
    control = control_mem[index];
    stream = stream_mem[index];
    request = '{
        slot: control[1:0],
        root: root_mem[index],
        log_n: control[6:2],
        stage_buf: control[7],
        factor_en: control[8],
        factor_buf: control[9],
        factor_start: start_mem[index],
        factor_step: step_mem[index],
        factor_bitrev: control[10],
        pre_squares: stream[4:0],
        stream_en: stream[5],
        stream_squares: stream[10:6],
        stream_log_wrap: stream[15:11],
        stream_log_batches: stream[20:16],
        factor_in_stage: control[12],
        factor_squares: control[17:13],
        stream_coset: control[18]
    };
    return request;
  endfunction

  function automatic int unsigned table_bits_of(input int unsigned index);
    return 32'(control_mem[index][6:2]);
  endfunction

  // a factor table of its own buffer, not one beside the stage tables
  function automatic bit uses_factor_buf(input tw_req_t request);
    return (request.factor_en && !request.factor_in_stage) || request.stream_en;
  endfunction

  // the build may write anywhere in its own buffers
  task automatic forget_targets(input int unsigned index);
    tw_req_t request;
    request = request_of(index);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      expect_known[request.stage_buf][entry] = 1'b0;
      if (uses_factor_buf(request)) expect_known[request.factor_buf][entry] = 1'b0;
    end
  endtask

  // entries outside the tables keep what the dma wrote
  task automatic expect_tables(input int unsigned index);
    tw_req_t request;
    int unsigned size;
    bit in_stage;
    request = request_of(index);
    size = 1 << table_bits_of(index);
    in_stage = request.factor_en && request.factor_in_stage;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if ((entry >= 1 && entry < size) ||
          (in_stage && entry >= ENTRIES / 2 && entry < ENTRIES / 2 + size)) begin
        expect_data[request.stage_buf][entry] = stage_mem[index*ENTRIES+entry][FIELD_W-1:0];
      end
      expect_known[request.stage_buf][entry] = 1'b1;
      if (request.factor_en && !in_stage) begin
        if (entry < size) begin
          expect_data[request.factor_buf][entry] = factor_mem[index*ENTRIES+entry][FIELD_W-1:0];
        end
        expect_known[request.factor_buf][entry] = 1'b1;
      end
    end
  endtask

  // every entry of a buffer must be known and compared
  task automatic check_buffer(input bit buffer, inout bit ok, input bit descending = 1'b0);
    int unsigned compared_before;
    compared_before = compared_in[buffer];
    read_buffer(buffer, 1'b0, descending);
    if (compared_in[buffer] - compared_before != ENTRIES) begin
      $display("twiddle: buffer %0d: %0d entries compared", buffer,
               compared_in[buffer] - compared_before);
      ok = 1'b0;
    end
  endtask

  typedef enum {
    OTHER_IDLE,
    OTHER_READ,
    OTHER_WRITE
  } other_use_e;

  task automatic wait_done(input int unsigned index, input bit other_buf,
                           input other_use_e other_use, output longint unsigned build_cycles,
                           inout bit ok);
    longint unsigned start_cycle;
    bit expect_bad;
    start_cycle = cycle;
    expect_bad  = control_mem[index][11];
    while (!done_valid && cycle - start_cycle < 64'(BUILD_LIMIT)) begin
      if (other_use == OTHER_WRITE) dma_write(other_buf, 2 * $urandom_range(0, ENTRIES / 2 - 1));
      else if (other_use == OTHER_READ) read_other(other_buf);
      @(posedge clk);
    end
    build_cycles = cycle - start_cycle;
    rd_valid  <= '0;
    dwr_valid <= 1'b0;
    if (!done_valid) begin
      $display("twiddle: case %0d: no done within %0d cycles", index, BUILD_LIMIT);
      failed++;
      $error("twiddle: build watchdog");
      $finish;
    end
    if (done_slot !== control_mem[index][1:0] || done_bad_root !== expect_bad) begin
      $display("twiddle: case %0d: done slot %0d bad_root %0b, expected slot %0d bad_root %0b",
               index, done_slot, done_bad_root, control_mem[index][1:0], expect_bad);
      ok = 1'b0;
    end
  endtask

  task automatic finish_case(input int unsigned index, input bit ok,
                             input int unsigned mismatches_before);
    if (mismatches != mismatches_before) ok = 1'b0;
    if (ok) passed++;
    else begin
      failed++;
      $display("twiddle: case %0d failed", index);
    end
  endtask

  // Cases in one buffer read or write the other one during the build, in turn.
  task automatic run_case(input int unsigned index);
    tw_req_t request;
    int unsigned log_n;
    int unsigned mismatches_before;
    int unsigned done_before;
    longint unsigned build_cycles;
    bit expect_bad;
    other_use_e other_use;
    bit ok;

    request = request_of(index);
    log_n = 32'(request.log_n);
    expect_bad = control_mem[index][11];
    if (uses_factor_buf(request)) other_use = OTHER_IDLE;
    else if (index % 2 == 1) other_use = OTHER_WRITE;
    else other_use = OTHER_READ;
    ok = 1'b1;
    mismatches_before = mismatches;

    scribble(request.stage_buf);
    if (uses_factor_buf(request) || other_use == OTHER_WRITE) scribble(!request.stage_buf);
    forget_targets(index);

    repeat ($urandom_range(0, 3)) @(posedge clk);
    req <= request;
    req_valid <= 1'b1;
    wait_accept();
    done_before = done_count;
    req_valid <= 1'b0;
    req <= '0;
    wait_done(index, !request.stage_buf, other_use, build_cycles, ok);
    @(posedge clk);
    repeat (8) @(posedge clk);
    if (done_count != done_before + 1) begin
      $display("twiddle: case %0d: %0d done pulses", index, done_count - done_before);
      ok = 1'b0;
    end
    $display("twiddle: case %0d: log_n %0d, %0d cycles from request to done", index, log_n,
             build_cycles);
    if (log_n == 12 && !expect_bad) begin
      $display("cycles build log_n 12 %s: %0d",
               request.factor_en ? "stage and factor tables" : "stage tables", build_cycles);
    end
    if (LOG_ONCHIP == 12 && log_n == 12 && !expect_bad && !request.factor_en) begin
      stage_build_count++;
      if (build_cycles < stage_cycles_min) stage_cycles_min = build_cycles;
      if (build_cycles > stage_cycles_max) stage_cycles_max = build_cycles;
      if (build_cycles > STAGE_BUDGET) begin
        $display("twiddle: case %0d: stage tables took %0d cycles, more than %0d", index,
                 build_cycles, STAGE_BUDGET);
        ok = 1'b0;
      end
    end
    if (request.factor_en && request.factor_in_stage && !expect_bad) begin
      $display("cycles build log_n %0d with a coset table of %0d squares: %0d", log_n,
               request.factor_squares, build_cycles);
    end

    if (!expect_bad) begin
      expect_tables(index);
      check_buffer(request.stage_buf, ok);
      if (uses_factor_buf(request)) check_buffer(request.factor_buf, ok);
      read_buffer(request.stage_buf, 1'b1);
    end
    if (other_use == OTHER_WRITE) check_buffer(!request.stage_buf, ok);
    finish_case(index, ok, mismatches_before);
  endtask

  // Two good builds into different buffers, the second request waiting while the first runs.
  task automatic run_pair(input int unsigned first, input int unsigned second);
    tw_req_t request;
    int unsigned mismatches_before;
    int unsigned done_before;
    longint unsigned build_cycles;
    bit ok;

    ok = 1'b1;
    mismatches_before = mismatches;
    scribble(1'b0);
    scribble(1'b1);
    forget_targets(first);
    forget_targets(second);
    done_before = done_count;

    req <= request_of(first);
    req_valid <= 1'b1;
    wait_accept();
    req <= request_of(second);
    @(posedge clk);
    if (req_ready) begin
      $display("twiddle: pair %0d %0d: ready while the first build runs", first, second);
      ok = 1'b0;
    end
    while (!done_valid) @(posedge clk);
    if (done_slot !== control_mem[first][1:0]) ok = 1'b0;
    @(posedge clk);
    if (!req_ready) begin
      $display("twiddle: pair %0d %0d: second request not taken after done", first, second);
      ok = 1'b0;
    end
    req_valid <= 1'b0;
    wait_done(second, 1'b0, OTHER_IDLE, build_cycles, ok);
    repeat (8) @(posedge clk);
    if (done_count != done_before + 2) begin
      $display("twiddle: pair %0d %0d: %0d done pulses", first, second, done_count - done_before);
      ok = 1'b0;
    end
    expect_tables(first);
    expect_tables(second);
    check_buffer(1'b0, ok);
    check_buffer(1'b1, ok);
    $display("twiddle: cases %0d and %0d back to back", first, second);
    finish_case(second, ok, mismatches_before);
  endtask

  // The unit must be idle again within the drain of its multiplier, with no table offered.
  task automatic wait_idle(input int unsigned index, inout bit ok);
    int unsigned waited;
    waited = 0;
    while (!req_ready && waited < IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!req_ready) begin
      $display("twiddle: case %0d: not ready for a request %0d cycles after the stream", index,
               IDLE_LIMIT);
      ok = 1'b0;
    end
    repeat (2) @(posedge clk);
  endtask

  // let reads in flight return before a counted check
  task automatic stop_reads();
    rd_valid <= '0;
    repeat (TW_RD_LATENCY + 1) @(posedge clk);
  endtask

  task automatic pulse_cancel();
    cancel <= 1'b1;
    @(posedge clk);
    cancel <= 1'b0;
  endtask

  task automatic pulse_used();
    factor_used <= 1'b1;
    @(posedge clk);
    factor_used <= 1'b0;
  endtask

  // wait for a batch table while the lanes read the stage tables
  task automatic wait_batch(input int unsigned index, input int unsigned batch, input bit stage_buf,
                            input longint unsigned start_cycle, inout bit ok);
    longint unsigned build_cycles;
    while (!factor_ready && cycle - start_cycle < 64'(BUILD_LIMIT)) begin
      read_other(stage_buf);
      @(posedge clk);
    end
    if (!factor_ready) begin
      $display("twiddle: case %0d: batch %0d not ready within %0d cycles", index, batch,
               BUILD_LIMIT);
      failed++;
      $error("twiddle: stream watchdog");
      $finish;
    end
    build_cycles = ready_cycle - (batch == 0 ? done_cycle : used_cycle);
    $display("twiddle: case %0d: batch %0d ready %0d cycles after %s", index, batch, build_cycles,
             batch == 0 ? "done" : "the previous batch was used");
    if (batch != 0 && control_mem[index][18]) begin
      coset_batch_count++;
      if (build_cycles < coset_cycles_min) coset_cycles_min = build_cycles;
      if (build_cycles > coset_cycles_max) coset_cycles_max = build_cycles;
    end
    if (batch != 0) begin
      batch_count++;
      if (build_cycles < batch_cycles_min) batch_cycles_min = build_cycles;
      if (build_cycles > batch_cycles_max) batch_cycles_max = build_cycles;
      if (LOG_ONCHIP == 12 && build_cycles > BATCH_BUDGET) begin
        $display("twiddle: case %0d: batch %0d took %0d cycles, more than %0d", index, batch,
                 build_cycles, BATCH_BUDGET);
        ok = 1'b0;
      end
    end
  endtask

  task automatic expect_batch(input int unsigned index, input int unsigned batch,
                              input bit factor_buf);
    int unsigned first;
    first = (batch_base_mem[index] + batch) * ENTRIES;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      expect_data[factor_buf][entry]  = batch_mem[first+entry][FIELD_W-1:0];
      expect_known[factor_buf][entry] = 1'b1;
    end
  endtask

  task automatic forget_buffer(input bit buffer);
    for (int unsigned entry = 0; entry < ENTRIES; entry++) expect_known[buffer][entry] = 1'b0;
  endtask

  // A factor stream: stage tables, then every batch table checked whole in turn.
  task automatic run_stream_case(input int unsigned index);
    tw_req_t request;
    logic [31:0] stream;
    int unsigned batches;
    int unsigned cancel_mode;
    int unsigned event_batch;
    int unsigned mismatches_before;
    int unsigned done_before;
    int unsigned stray_before;
    int unsigned open_before;
    longint unsigned build_cycles;
    longint unsigned start_cycle;
    bit expect_bad;
    bit late;
    bit cancelled;
    bit ok;

    request = request_of(index);
    stream = stream_mem[index];
    batches = 1 << stream[20:16];
    cancel_mode = 32'(stream[22:21]);
    event_batch = 32'(stream[25:23]);
    late = stream[26];
    expect_bad = control_mem[index][11];
    cancelled = 1'b0;
    ok = 1'b1;
    mismatches_before = mismatches;
    stray_before = stray_factor_ready;
    open_before = ready_while_open;

    scribble(1'b0);
    scribble(1'b1);
    forget_targets(index);
    req <= request;
    req_valid <= 1'b1;
    wait_accept();
    done_before = done_count;
    stream_open = 1'b1;
    req_valid <= 1'b0;
    req <= '0;

    if (cancel_mode == CANCEL_STAGES) begin
      repeat (CANCEL_DELAY) @(posedge clk);
      if (done_count != done_before) begin
        $display("twiddle: case %0d: stage tables done before the cancel", index);
        ok = 1'b0;
      end
      pulse_cancel();
      stream_open = 1'b0;
      cancelled   = 1'b1;
      wait_idle(index, ok);
    end else begin
      wait_done(index, !request.stage_buf, OTHER_IDLE, build_cycles, ok);
      if (expect_bad) stream_open = 1'b0;
      $display("twiddle: case %0d: log_n %0d, %0d cycles from request to done", index,
               request.log_n, build_cycles);
      @(posedge clk);
    end

    if (expect_bad && !cancelled) begin
      stream_open = 1'b0;
      wait_idle(index, ok);
      repeat (2 * bnt_twiddle_pkg::TW_DEP_GAP) @(posedge clk);
    end else if (!cancelled) begin
      expect_tables(index);
      for (int unsigned batch = 0; batch < batches && !cancelled; batch++) begin
        start_cycle = cycle;
        if (cancel_mode == CANCEL_BUILD && batch == event_batch) begin
          for (int unsigned wait_cycle = 0; wait_cycle < ENTRIES / 2; wait_cycle++) begin
            read_other(request.stage_buf);
            @(posedge clk);
          end
          stop_reads();
          if (factor_ready) begin
            $display("twiddle: case %0d: batch %0d ready too early to cancel", index, batch);
            ok = 1'b0;
          end
          pulse_cancel();
          stream_open = 1'b0;
          cancelled   = 1'b1;
          wait_idle(index, ok);
        end else begin
          if (batch == 0) check_buffer(request.stage_buf, ok);
          expect_batch(index, batch, request.factor_buf);
          wait_batch(index, batch, request.stage_buf, start_cycle, ok);
          check_buffer(request.factor_buf, ok, 1'b1);
          if (cancel_mode == CANCEL_READY && batch == event_batch) begin
            pulse_cancel();
            stream_open = 1'b0;
            cancelled   = 1'b1;
            wait_idle(index, ok);
          end else begin
            if (late && batch == 1) begin
              for (int unsigned wait_cycle = 0; wait_cycle < LATE_CYCLES; wait_cycle++) begin
                read_other(request.stage_buf);
                @(posedge clk);
                if (!factor_ready) begin
                  $display("twiddle: case %0d: batch %0d withdrawn before its use", index, batch);
                  ok = 1'b0;
                end
              end
              stop_reads();
              check_buffer(request.factor_buf, ok);
            end
            pulse_used();
            forget_buffer(request.factor_buf);
            @(negedge clk);
            if (factor_ready) begin
              $display("twiddle: case %0d: batch %0d still offered after its use", index, batch);
              ok = 1'b0;
            end
          end
        end
      end
      if (!cancelled) begin
        stream_open = 1'b0;
        wait_idle(index, ok);
      end
      check_buffer(request.stage_buf, ok);
    end

    if (done_count != done_before + (cancel_mode == CANCEL_STAGES ? 0 : 1)) begin
      $display("twiddle: case %0d: %0d done pulses", index, done_count - done_before);
      ok = 1'b0;
    end
    if (stray_factor_ready != stray_before || ready_while_open != open_before) begin
      $display("twiddle: case %0d: table offered outside the stream %0d cycles, %s %0d cycles",
               index, stray_factor_ready - stray_before, "ready while the stream was open",
               ready_while_open - open_before);
      ok = 1'b0;
    end
    forget_buffer(request.factor_buf);
    finish_case(index, ok, mismatches_before);
  endtask

  initial begin
    string dir;
    int pair_first;
    int pair_second;
    cycle = 0;
    stream_open = 1'b0;
    ready_q = 1'b0;
    ready_while_open = 0;
    stray_factor_ready = 0;
    batch_count = 0;
    batch_cycles_min = '1;
    batch_cycles_max = 0;
    coset_batch_count = 0;
    coset_cycles_min = '1;
    coset_cycles_max = 0;
    stage_build_count = 0;
    stage_cycles_min = '1;
    stage_cycles_max = 0;
    compared = 0;
    compared_in = '{0, 0};
    mismatches = 0;
    done_count = 0;
    passed = 0;
    failed = 0;
    read_stage1 = '{valid: '0, buf_sel: 1'b0, addr: '0};
    read_stage2 = '{valid: '0, buf_sel: 1'b0, addr: '0};
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int entry = 0; entry < ENTRIES; entry++) expect_known[buffer][entry] = 1'b0;
    end
    if (LOG_ONCHIP == 12 && STAGE_BUDGET == 0) begin
      $error("twiddle: no stage table budget set");
      $finish;
    end
    if (!$value$plusargs("dir=%s", dir)) begin
      $error("twiddle: +dir= names the model's output folder");
      $finish;
    end
    $readmemh({dir, "/count.hex"}, count_mem);
    $readmemh({dir, "/control.hex"}, control_mem);
    $readmemh({dir, "/root.hex"}, root_mem);
    $readmemh({dir, "/start.hex"}, start_mem);
    $readmemh({dir, "/step.hex"}, step_mem);
    $readmemh({dir, "/stage.hex"}, stage_mem);
    $readmemh({dir, "/factor.hex"}, factor_mem);
    $readmemh({dir, "/stream.hex"}, stream_mem);
    $readmemh({dir, "/batch_base.hex"}, batch_base_mem);
    $readmemh({dir, "/batches.hex"}, batch_mem);
    if (count_mem[0] == 0 || count_mem[0] > MAX_CASES) begin
      $error("twiddle: %0d cases read from %s", count_mem[0], dir);
      $finish;
    end
    for (int unsigned index = 0; index < count_mem[0]; index++) begin
      if (batch_base_mem[index] + (1 << stream_mem[index][20:16]) > MAX_BATCHES) begin
        $error("twiddle: case %0d needs more than %0d batch tables", index, MAX_BATCHES);
        $finish;
      end
    end

    rst_n = 1'b0;
    idle_ports();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned index = 0; index < count_mem[0]; index++) begin
      if (stream_mem[index][5]) run_stream_case(index);
      else run_case(index);
    end

    // the first good single-buffer builds of each buffer
    pair_first  = -1;
    pair_second = -1;
    for (int index = 0; index < int'(count_mem[0]); index++) begin
      if (!control_mem[index][11] && !control_mem[index][8] && !stream_mem[index][5]) begin
        if (pair_first < 0) pair_first = index;
        else if (pair_second < 0 && control_mem[index][7] != control_mem[pair_first][7]) begin
          pair_second = index;
        end
      end
    end
    if (pair_second < 0) begin
      $display("twiddle: no pair of builds for the back-to-back case");
      failed++;
    end else run_pair(pair_first, pair_second);

    if (batch_count == 0) begin
      $display("twiddle: no batch table after the first of a stream was measured");
      failed++;
    end else begin
      $display("twiddle: %0d later batch tables, %0d to %0d cycles from use to ready", batch_count,
               batch_cycles_min, batch_cycles_max);
    end
    if (coset_batch_count == 0) begin
      $display("twiddle: no batch table after the first of a coset stream was measured");
      failed++;
    end else begin
      $display("twiddle: %0d of them in coset streams, %0d to %0d cycles from use to ready",
               coset_batch_count, coset_cycles_min, coset_cycles_max);
    end
    if (LOG_ONCHIP == 12) begin
      if (stage_build_count == 0) begin
        $display("twiddle: no stage tables of 2^12 points were measured");
        failed++;
      end else begin
        $display("twiddle: stage tables of 2^12 points built in %0d to %0d cycles over %0d builds, budget %0d",
                 stage_cycles_min, stage_cycles_max, stage_build_count, STAGE_BUDGET);
      end
    end
    if (stray_factor_ready != 0) begin
      $display("twiddle: %0d cycles of a factor table offered outside a stream",
               stray_factor_ready);
      failed++;
    end
    $display("twiddle: %0d entries compared, %0d mismatches", compared, mismatches);
    $display("twiddle: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != count_mem[0] + 1) $error("twiddle: %0d cases failed", failed);
    $finish;
  end

endmodule
