module bnt_reversal_tb;
  import bnt_pkg::*;

  parameter int unsigned LOG_ONCHIP = 8;
  parameter int unsigned FIELD_W = 32;
  parameter logic [255:0] MODULUS = 256'h7f000001;
  // sizes above the scratchpad in the functional runs, and the size of the rate run
  parameter int unsigned SIZES = 3;
  parameter int unsigned RATE_LOG_N = 14;

  localparam int unsigned MAX_LOG_N = max_log_n(MODULUS, LOG_ONCHIP);
  localparam int unsigned GROUP_LOG = LOG_ONCHIP >= 7 ? 3 : (LOG_ONCHIP >= 5 ? 2 : 1);
  localparam int unsigned ROW_BYTES = SLOT_BYTES << GROUP_LOG;
  localparam logic [255:0] FIELD_MASK = field_mask(FIELD_W);
  localparam int unsigned RESET_CYCLES = 4;
  // cycles without a done of the dma units while the job runs
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned QUIET_CYCLES = 200;

  logic clk;
  logic rst_n;
  bnt_tb_pkg::cycle_t cycle;
  int unsigned errors;
  int unsigned jobs;

  // reversal unit
  logic start;
  logic [JOB_ID_W-1:0] slot;
  logic [LOG_N_W-1:0] log_n;
  logic [AXI_ADDR_W-1:0] src;
  logic [AXI_ADDR_W-1:0] dst;
  logic check;
  logic stop;
  logic busy;
  logic done;
  job_status_t status;
  logic ld_valid;
  logic ld_done_valid;
  logic st_valid;
  logic st_done_valid;

  // job model
  logic [FIELD_W-1:0] source[];
  longint unsigned job_start;
  longint unsigned last_progress;
  int unsigned aborted;
  int unsigned two_error_jobs;

  bnt_reversal_harness #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cycle        (cycle),
      .i_start        (start),
      .i_slot         (slot),
      .i_log_n        (log_n),
      .i_src          (src),
      .i_dst          (dst),
      .i_check        (check),
      .i_stop         (stop),
      .o_busy         (busy),
      .o_done         (done),
      .o_status       (status),
      .o_ld_valid     (ld_valid),
      .o_ld_done_valid(ld_done_valid),
      .o_st_valid     (st_valid),
      .o_st_done_valid(st_done_valid)
  );

  initial clk = 1'b1;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!busy || ld_done_valid || st_done_valid) last_progress = cycle;
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $error("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // helpers
  task automatic error(input string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endtask

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned reverse_bits(input int unsigned value, input int unsigned bits);
    int unsigned reversed;
    reversed = 0;
    for (int i = 0; i < bits; i++) if (value[i]) reversed[bits-1-i] = 1'b1;
    return reversed;
  endfunction

  function automatic logic [FIELD_W-1:0] random_canonical();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom();
    return FIELD_W'((value & FIELD_MASK) % MODULUS);
  endfunction

  function automatic logic [255:0] read_element(input logic [AXI_ADDR_W-1:0] base,
                                                input int unsigned i);
    logic [AXI_DATA_W-1:0] beat;
    logic [AXI_ADDR_W-1:0] addr;
    addr = base + 32 * longint'(i);
    beat = u_harness.u_mem.peek(addr);
    return beat[addr[5]*256+:256];
  endfunction

  function automatic void write_element(input logic [AXI_ADDR_W-1:0] base, input int unsigned i,
                                        input logic [255:0] value);
    logic [AXI_DATA_W-1:0] beat;
    logic [AXI_ADDR_W-1:0] addr;
    addr = base + 32 * longint'(i);
    beat = u_harness.u_mem.peek(addr);
    beat[addr[5]*256+:256] = value;
    u_harness.u_mem.preload(addr, beat);
  endfunction

  // Vectors sit at random 256-byte offsets, some of them across a 4 GiB boundary, so the
  // request address adds carry into the upper half.
  function automatic logic [AXI_ADDR_W-1:0] place(input int unsigned region, input int unsigned n,
                                                  input bit straddle);
    logic [AXI_ADDR_W-1:0] base;
    base = (64'(region) + 64'd2) << 32;
    if (straddle) base = base - ((32 * (64'd1 << n) / 2) & ~64'hff);
    else base = base + 64'(256 * $urandom_range(4096));
    return base;
  endfunction

  function automatic void random_memory(input int unsigned percent);
    u_harness.u_mem.configure($urandom_range(150, 1), $urandom_range(60, 1), percent, 1'b1,
                              $urandom());
  endfunction

  // job driver, the status is checked by the caller
  task automatic run_job(input int unsigned n, input logic [AXI_ADDR_W-1:0] from,
                         input logic [AXI_ADDR_W-1:0] to, input bit checked,
                         input int unsigned stop_after, output job_status_t result,
                         output longint unsigned cycles);
    @(posedge clk);
    start <= 1'b1;
    slot  <= 2'($urandom());
    log_n <= LOG_N_W'(n);
    src   <= from;
    dst   <= to;
    check <= checked;
    job_start = cycle;
    last_progress = cycle;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy) error("not busy after the start");
    fork
      begin
        if (stop_after != 0) begin
          repeat (stop_after) @(posedge clk);
          stop <= 1'b1;
        end
        wait (1'b0);
      end
      begin
        do @(posedge clk); while (!done);
      end
    join_any
    disable fork;
    cycles = cycle - job_start;
    result = status;
    stop <= 1'b0;
    @(posedge clk);
    if (busy || done) error("busy or done after the done pulse");
    jobs++;
  endtask

  // every transaction has ended by the done pulse and none follows
  task automatic check_drained();
    int unsigned ars;
    int unsigned aws;
    if (u_harness.bus_busy()) error("bus transactions outstanding after the done pulse");
    ars = u_harness.ar_count;
    aws = u_harness.aw_count;
    repeat (QUIET_CYCLES) @(posedge clk);
    if (u_harness.ar_count != ars || u_harness.aw_count != aws)
      error("bus traffic after the done pulse");
    if (ld_valid || st_valid) error("request after the done pulse");
  endtask

  // Offenders in the source image stay below 2^FIELD_W, so they also pass unchanged when the
  // check is off.
  task automatic fill_source(input logic [AXI_ADDR_W-1:0] base, input int unsigned n,
                             input int unsigned offenders, output int unsigned lowest);
    source = new[1 << n];
    lowest = '1;
    for (int i = 0; i < (1 << n); i++) source[i] = random_canonical();
    for (int k = 0; k < offenders; k++) begin
      int unsigned i;
      i = $urandom_range((1 << n) - 1);
      source[i] = FIELD_W'(MODULUS) + FIELD_W'($urandom_range(1000));
      if (i < lowest) lowest = i;
    end
    for (int i = 0; i < (1 << n); i++) write_element(base, i, 256'(source[i]));
  endtask

  task automatic check_permutation(input logic [AXI_ADDR_W-1:0] base, input int unsigned n,
                                   input string name);
    int unsigned wrong;
    wrong = 0;
    for (int i = 0; i < (1 << n); i++) begin
      int unsigned position;
      logic [255:0] value;
      position = reverse_bits(i, n);
      value = read_element(base, position);
      if (value != 256'(source[i])) begin
        if (wrong < 4) begin
          error($sformatf(
                "%s: element %0d at %0d is %h, expected %h", name, i, position, value, source[i]));
        end
        wrong++;
      end
    end
    if (wrong != 0) error($sformatf("%s: %0d elements misplaced", name, wrong));
  endtask

  // cases
  task automatic case_permutation(input int unsigned n, input bit in_place);
    logic [AXI_ADDR_W-1:0] from;
    logic [AXI_ADDR_W-1:0] to;
    job_status_t result;
    longint unsigned cycles;
    int unsigned lowest;
    bit offenders;
    string name;
    from = place(0, n, chance(30));
    to = in_place ? from : place(1, n, chance(30));
    // without the check, elements up to 2^FIELD_W - 1 pass unchanged
    offenders = chance(30);
    fill_source(from, n, offenders ? 3 : 0, lowest);
    random_memory(chance(50) ? 20 : 0);
    name = $sformatf("log_n %0d %s", n, in_place ? "in place" : "out of place");
    run_job(n, from, to, !offenders && chance(50), 0, result, cycles);
    if (result != job_status_t'{code: ST_DONE, default: '0}) begin
      error($sformatf("%s: status %p", name, result));
    end
    check_permutation(to, n, name);
    $display("%s: done in %0d cycles", name, cycles);
  endtask

  task automatic case_non_canonical(input int unsigned n, input bit in_place);
    logic [AXI_ADDR_W-1:0] from;
    logic [AXI_ADDR_W-1:0] to;
    job_status_t result;
    longint unsigned cycles;
    int unsigned lowest;
    from = place(0, n, 1'b0);
    to   = in_place ? from : place(1, n, 1'b0);
    fill_source(from, n, $urandom_range(4, 1), lowest);
    random_memory(20);
    run_job(n, from, to, 1'b1, 0, result, cycles);
    if (result.code != ST_NON_CANONICAL || result.index != INDEX_W'(lowest) ||
        result.axi_write || result.axi_resp != 0 || result.err_addr != 0) begin
      error($sformatf("non-canonical at %0d, log_n %0d: status %p", lowest, n, result));
    end
    check_drained();
    $display("log_n %0d non-canonical %s: index %0d", n, in_place ? "in place" : "out of place",
             result.index);
  endtask

  task automatic case_bus_error(input int unsigned n, input bit write);
    logic [AXI_ADDR_W-1:0] from;
    logic [AXI_ADDR_W-1:0] to;
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [1:0] resp;
    job_status_t result;
    longint unsigned cycles;
    int unsigned lowest;
    int unsigned first;
    from = place(0, n, 1'b0);
    to   = chance(50) ? from : place(1, n, 1'b0);
    fill_source(from, n, 0, lowest);
    random_memory(20);
    first = $urandom_range((1 << n) - 1);
    lo = (write ? to : from) + 32 * longint'(first);
    hi = lo + 32 * longint'($urandom_range(3)) + 31;
    resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    u_harness.u_mem.add_error(lo, hi, write, resp);
    run_job(n, from, to, 1'b1, 0, result, cycles);
    u_harness.u_mem.clear_errors();
    // the reported burst is a group row that touches the faulty range
    if (result.code != ST_AXI_ERROR || result.axi_write != write || result.axi_resp != resp ||
        result.index != 0 || (result.err_addr - (write ? to : from)) % ROW_BYTES != 0 ||
        result.err_addr > hi || result.err_addr + ROW_BYTES <= lo) begin
      error($sformatf(
            "%s error at %h, log_n %0d: status %p", write ? "write" : "read", lo, n, result));
    end
    check_drained();
    $display("log_n %0d %s error at %h: reported at %h", n, write ? "write" : "read", lo,
             result.err_addr);
  endtask

  // A read range and a write range fail in one job. The reported burst is the one whose error
  // response came first at the ports, whichever transfer completes first.
  task automatic case_two_errors(input int unsigned n);
    logic [AXI_ADDR_W-1:0] from;
    logic [AXI_ADDR_W-1:0] to;
    logic [AXI_ADDR_W-1:0] read_lo;
    logic [AXI_ADDR_W-1:0] write_lo;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    job_status_t result;
    job_status_t first_error;
    longint unsigned cycles;
    int unsigned lowest;
    from = place(0, n, 1'b0);
    to   = place(1, n, 1'b0);
    fill_source(from, n, 0, lowest);
    random_memory(20);
    read_lo   = from + 32 * longint'($urandom_range((1 << n) - 1, (1 << n) / 2));
    write_lo  = to + 32 * longint'($urandom_range((1 << n) / 2));
    read_resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    u_harness.u_mem.add_error(read_lo, read_lo + 31, 1'b0, read_resp);
    write_resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    u_harness.u_mem.add_error(write_lo, write_lo + 31, 1'b1, write_resp);
    u_harness.clear_port_errors();
    run_job(n, from, to, 1'b1, 0, result, cycles);
    u_harness.u_mem.clear_errors();
    first_error = u_harness.port_error;
    if (!u_harness.port_error_seen) error("two errors: no error response at the ports");
    else if (result != first_error) begin
      error($sformatf(
            "two errors, log_n %0d: status %p, first at the ports %p", n, result, first_error));
    end
    if (u_harness.port_errors > 1) two_error_jobs++;
    check_drained();
    $display("log_n %0d two errors: %0d error responses, reported %s at %h", n,
             u_harness.port_errors, result.axi_write ? "write" : "read", result.err_addr);
  endtask

  task automatic case_stop(input int unsigned n);
    logic [AXI_ADDR_W-1:0] from;
    logic [AXI_ADDR_W-1:0] to;
    job_status_t result;
    longint unsigned cycles;
    int unsigned lowest;
    int unsigned delay;
    from = place(0, n, 1'b0);
    to   = chance(50) ? from : place(1, n, 1'b0);
    fill_source(from, n, 0, lowest);
    random_memory(20);
    delay = $urandom_range(60 << (n - LOG_ONCHIP), 1);
    run_job(n, from, to, 1'b1, delay, result, cycles);
    // a stop that comes after the last store has been issued leaves a finished pass
    if (result == job_status_t'{code: ST_ABORTED, default: '0}) aborted++;
    else if (result == job_status_t'{code: ST_DONE, default: '0})
      check_permutation(to, n, "stop");
    else error($sformatf("stop after %0d cycles, log_n %0d: status %p", delay, n, result));
    check_drained();
    $display("log_n %0d stop after %0d cycles: %s after %0d cycles", n, delay,
             result.code == ST_ABORTED ? "aborted" : "done", cycles);
  endtask

  // 150-cycle reads
  task automatic case_rate(input int unsigned n, input int unsigned write_latency,
                           input int unsigned stall_percent);
    logic [AXI_ADDR_W-1:0] from;
    job_status_t result;
    longint unsigned cycles;
    int unsigned lowest;
    from = place(0, n, 1'b0);
    fill_source(from, n, 0, lowest);
    u_harness.u_mem.configure(150, write_latency, stall_percent, 1'b1, $urandom());
    run_job(n, from, from, 1'b0, 0, result, cycles);
    if (result != job_status_t'{code: ST_DONE, default: '0})
      error($sformatf("rate: status %p", result));
    check_permutation(from, n, "rate");
    $display("perf: log_onchip %0d, log_n %0d, write latency %0d, %0d%% stalls: %0d cycles,",
             LOG_ONCHIP, n, write_latency, stall_percent, cycles, " %0d per 2^12 elements",
             cycles >> (n - 12));
  endtask

  // sequence
  initial begin
    int unsigned top;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    jobs = 0;
    start = 1'b0;
    slot = '0;
    log_n = '0;
    src = '0;
    dst = '0;
    check = 1'b0;
    stop = 1'b0;
    job_start = 0;
    last_progress = 0;
    aborted = 0;
    two_error_jobs = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if ($test$plusargs("rate")) begin
      if (RATE_LOG_N > MAX_LOG_N || RATE_LOG_N <= LOG_ONCHIP) error("rate size out of range");
      else begin
        case_rate(RATE_LOG_N, 150, 0);
        case_rate(RATE_LOG_N, 150, 20);
        case_rate(RATE_LOG_N, 20, 0);
      end
    end else begin
      top = LOG_ONCHIP + SIZES < MAX_LOG_N ? LOG_ONCHIP + SIZES : MAX_LOG_N;
      for (int unsigned n = LOG_ONCHIP + 1; n <= top; n++) begin
        case_permutation(n, 1'b0);
        case_permutation(n, 1'b1);
        case_non_canonical(n, chance(50));
      end
      for (int unsigned k = 0; k < 3; k++) begin
        case_bus_error($urandom_range(top, LOG_ONCHIP + 1), 1'b0);
        case_bus_error($urandom_range(top, LOG_ONCHIP + 1), 1'b1);
        case_stop($urandom_range(top, LOG_ONCHIP + 1));
      end
      for (int unsigned k = 0; k < 6; k++) case_two_errors($urandom_range(top, LOG_ONCHIP + 1));
      if (two_error_jobs == 0) error("no job had two error responses");
      // the same unit runs the next job normally after every outcome
      case_permutation(top, 1'b1);
      if (aborted == 0) error("no stop ended a job as aborted");
    end

    if (u_harness.u_mem.protocol_errors != 0)
      error($sformatf("%0d bus protocol errors", u_harness.u_mem.protocol_errors));
    if (errors != 0) $error("reversal test failed, %0d errors", errors);
    else $display("reversal test passed, %0d jobs", jobs);
    $finish;
  end

endmodule
