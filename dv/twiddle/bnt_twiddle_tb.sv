module bnt_twiddle_tb;
  import bnt_pkg::*;

  parameter int unsigned LANES = 4;
  parameter int unsigned LOG_ONCHIP = 12;
  parameter int unsigned FIELD_W = 256;
  parameter logic [255:0] MODULUS = BLS_P;

  localparam int unsigned ENTRIES = 1 << LOG_ONCHIP;
  localparam int unsigned MAX_CASES = 64;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned BUILD_LIMIT = 4 * ENTRIES + 2000;
  localparam int unsigned REPORT_LIMIT = 20;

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

  // cases from the model
  logic [31:0] count_mem[1];
  logic [31:0] control_mem[MAX_CASES];
  logic [255:0] root_mem[MAX_CASES];
  logic [255:0] start_mem[MAX_CASES];
  logic [255:0] step_mem[MAX_CASES];
  logic [255:0] stage_mem[MAX_CASES*ENTRIES];
  logic [255:0] factor_mem[MAX_CASES*ENTRIES];

  // what each buffer must hold
  logic [FIELD_W-1:0] expect_data[2][ENTRIES];
  bit expect_known[2][ENTRIES];

  longint unsigned cycle;
  int unsigned compared;
  int unsigned mismatches;
  int unsigned done_count;
  int unsigned passed;
  int unsigned failed;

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

  // read monitor
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (read_stage2.valid[lane]
            && expect_known[read_stage2.buf_sel][read_stage2.addr[lane]]) begin
          compared++;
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
  endtask

  // fill a buffer with random words through the dma port
  task automatic scribble(input bit buffer);
    logic [FIELD_W-1:0] word;
    for (int unsigned entry = 0; entry < ENTRIES; entry += 2) begin
      @(posedge clk);
      dwr_valid <= 1'b1;
      dwr_buf   <= buffer;
      for (int port = 0; port < 2; port++) begin
        for (int bit_index = 0; bit_index < FIELD_W; bit_index += 32) begin
          word = (word << 32) | FIELD_W'($urandom());
        end
        dwr_addr[port] <= LOG_ONCHIP'(entry + port);
        dwr_data[port] <= word;
        expect_data[buffer][entry+port]  = word;
        expect_known[buffer][entry+port] = 1'b1;
      end
    end
    @(posedge clk);
    dwr_valid <= 1'b0;
  endtask

  // One group of reads. Lanes read an aligned run of entries, which sit in distinct banks;
  // in the mixed pattern some lanes idle and some repeat lane 0's entry.
  task automatic read_group(input bit buffer, input int unsigned base, input bit mixed);
    @(posedge clk);
    rd_buf <= buffer;
    for (int lane = 0; lane < LANES; lane++) begin
      rd_valid[lane] <= mixed ? ($urandom_range(0, 3) != 0) : 1'b1;
      if (mixed && lane != 0 && $urandom_range(0, 3) == 0) rd_addr[lane] <= LOG_ONCHIP'(base);
      else rd_addr[lane] <= LOG_ONCHIP'(base + lane);
    end
  endtask

  task automatic read_buffer(input bit buffer, input bit mixed);
    for (int unsigned base = 0; base < ENTRIES; base += LANES) read_group(buffer, base, mixed);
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

  task automatic run_case(input int unsigned index);
    logic [31:0] control;
    int unsigned log_n;
    int unsigned table_bits;
    bit stage_buf;
    bit factor_en;
    bit factor_buf;
    bit expect_bad;
    int unsigned mismatches_before;
    int unsigned compared_before;
    int unsigned done_before;
    longint unsigned start_cycle;
    longint unsigned build_cycles;
    bit read_during_build;
    bit ok;

    control = control_mem[index];
    log_n = 32'(control[6:2]);
    stage_buf = control[7];
    factor_en = control[8];
    factor_buf = control[9];
    expect_bad = control[11];
    table_bits = log_n > LOG_ONCHIP ? LOG_ONCHIP : log_n;
    ok = 1'b1;
    mismatches_before = mismatches;

    scribble(stage_buf);
    if (factor_en) scribble(factor_buf);

    // the build may write anywhere in its own buffers
    for (int entry = 0; entry < ENTRIES; entry++) begin
      expect_known[stage_buf][entry] = 1'b0;
      if (factor_en) expect_known[factor_buf][entry] = 1'b0;
    end

    repeat ($urandom_range(0, 3)) @(posedge clk);
    req <= '{
        slot: control[1:0],
        root: root_mem[index],
        log_n: LOG_N_W'(log_n),
        stage_buf: stage_buf,
        factor_en: factor_en,
        factor_buf: factor_buf,
        factor_start: start_mem[index],
        factor_step: step_mem[index],
        factor_bitrev: control[10]
    };
    req_valid <= 1'b1;
    do @(posedge clk); while (!req_ready);
    start_cycle = cycle;
    done_before = done_count;
    req_valid <= 1'b0;
    req <= '0;
    read_during_build = !(factor_en && factor_buf != stage_buf);

    while (!done_valid && cycle - start_cycle < 64'(BUILD_LIMIT)) begin
      if (read_during_build) read_other(!stage_buf);
      @(posedge clk);
    end
    build_cycles = cycle - start_cycle;
    if (!done_valid) begin
      $display("twiddle: case %0d: no done within %0d cycles", index, BUILD_LIMIT);
      failed++;
      $error("twiddle: build watchdog");
      $finish;
    end
    if (done_slot !== control[1:0] || done_bad_root !== expect_bad) begin
      $display("twiddle: case %0d: done slot %0d bad_root %0b, expected slot %0d bad_root %0b",
               index, done_slot, done_bad_root, control[1:0], expect_bad);
      ok = 1'b0;
    end
    @(posedge clk);
    rd_valid <= '0;
    repeat (8) @(posedge clk);
    if (done_count != done_before + 1) begin
      $display("twiddle: case %0d: %0d done pulses", index, done_count - done_before);
      ok = 1'b0;
    end
    $display("twiddle: case %0d: log_n %0d, %0d cycles from request to done", index, log_n,
             build_cycles);
    if (log_n == 12 && !expect_bad && !factor_en) begin
      $display("cycles build log_n 12 stage tables: %0d", build_cycles);
    end
    if (log_n == 12 && !expect_bad && factor_en) begin
      $display("cycles build log_n 12 stage and factor tables: %0d", build_cycles);
    end

    // entries outside the tables keep what the dma wrote
    if (!expect_bad) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entry >= 1 && entry < (1 << table_bits)) begin
          expect_data[stage_buf][entry] = stage_mem[index*ENTRIES+entry][FIELD_W-1:0];
        end
        expect_known[stage_buf][entry] = 1'b1;
        if (factor_en) begin
          if (entry < (1 << table_bits)) begin
            expect_data[factor_buf][entry] = factor_mem[index*ENTRIES+entry][FIELD_W-1:0];
          end
          expect_known[factor_buf][entry] = 1'b1;
        end
      end
      compared_before = compared;
      read_buffer(stage_buf, 1'b0);
      if (factor_en) read_buffer(factor_buf, 1'b0);
      if (compared - compared_before != (factor_en ? 2 * ENTRIES : ENTRIES)) begin
        $display("twiddle: case %0d: %0d entries compared", index, compared - compared_before);
        ok = 1'b0;
      end
      read_buffer(stage_buf, 1'b1);
    end
    if (mismatches != mismatches_before) ok = 1'b0;
    if (ok) passed++;
    else begin
      failed++;
      $display("twiddle: case %0d failed", index);
    end
  endtask

  initial begin
    string dir;
    cycle = 0;
    compared = 0;
    mismatches = 0;
    done_count = 0;
    passed = 0;
    failed = 0;
    read_stage1 = '{valid: '0, buf_sel: 1'b0, addr: '0};
    read_stage2 = '{valid: '0, buf_sel: 1'b0, addr: '0};
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int entry = 0; entry < ENTRIES; entry++) expect_known[buffer][entry] = 1'b0;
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
    if (count_mem[0] == 0 || count_mem[0] > MAX_CASES) begin
      $error("twiddle: %0d cases read from %s", count_mem[0], dir);
      $finish;
    end

    rst_n = 1'b0;
    idle_ports();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int unsigned index = 0; index < count_mem[0]; index++) run_case(index);

    $display("twiddle: %0d entries compared, %0d mismatches", compared, mismatches);
    $display("twiddle: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != count_mem[0]) $error("twiddle: %0d cases failed", failed);
    $finish;
  end

endmodule
