module tb_top #(
    parameter int LANES = 4,
    parameter int LOG_ONCHIP = 12,
    parameter int FIELD_W = 256,
    parameter logic [255:0] MODULUS = 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001
);
  import bnt_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int START_RESET_CYCLES = 8;
  localparam byte CARRIAGE_RETURN = 8'h0d;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 2_000_000;
  localparam int SLOT_BITS = 256;
  localparam int SLOT_SHIFT = 5;
  localparam int REPORTED_MISMATCHES = 4;
  localparam logic [APB_ADDR_W-1:0] PERF_LANE_OPS_LO = 12'h068;
  localparam logic [63:0] GOLDEN = 64'h9e37_79b9_7f4a_7c15;

  // clock, reset and cycle count
  logic clk = 1'b1;
  logic rst_n = 1'b0;
  logic rst_n_nxt = 1'b0;
  cycle_t cycle = '0;
  longint unsigned max_cycles = DEFAULT_MAX_CYCLES;

  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus changes on the falling edge
  always @(negedge clk) rst_n = rst_n_nxt;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // axi
  id_t axi_awid;
  addr_t axi_awaddr;
  len_t axi_awlen;
  logic [AXI_SIZE_W-1:0] axi_awsize;
  logic [AXI_BURST_W-1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  beat_t axi_wdata;
  strb_t axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  id_t axi_bid;
  resp_t axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  id_t axi_arid;
  addr_t axi_araddr;
  len_t axi_arlen;
  logic [AXI_SIZE_W-1:0] axi_arsize;
  logic [AXI_BURST_W-1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  id_t axi_rid;
  beat_t axi_rdata;
  resp_t axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic irq;

  // a netlist has its parameters fixed at synthesis, so the testbench's own must match them
`ifdef BNT_NETLIST
  bnt_top u_dut (
`else
  bnt_top #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_dut (
`endif
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(axi_wready),
      .i_axi_bid(axi_bid),
      .i_axi_bresp(axi_bresp),
      .i_axi_bvalid(axi_bvalid),
      .o_axi_bready(axi_bready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .i_axi_rid(axi_rid),
      .i_axi_rdata(axi_rdata),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .o_irq(irq)
  );

  bnt_apb_master u_apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  bnt_axi_mem u_mem (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle),
      .i_axi_awid(axi_awid),
      .i_axi_awaddr(axi_awaddr),
      .i_axi_awlen(axi_awlen),
      .i_axi_awsize(axi_awsize),
      .i_axi_awburst(axi_awburst),
      .i_axi_awvalid(axi_awvalid),
      .o_axi_awready(axi_awready),
      .i_axi_wdata(axi_wdata),
      .i_axi_wstrb(axi_wstrb),
      .i_axi_wlast(axi_wlast),
      .i_axi_wvalid(axi_wvalid),
      .o_axi_wready(axi_wready),
      .o_axi_bid(axi_bid),
      .o_axi_bresp(axi_bresp),
      .o_axi_bvalid(axi_bvalid),
      .i_axi_bready(axi_bready),
      .i_axi_arid(axi_arid),
      .i_axi_araddr(axi_araddr),
      .i_axi_arlen(axi_arlen),
      .i_axi_arsize(axi_arsize),
      .i_axi_arburst(axi_arburst),
      .i_axi_arvalid(axi_arvalid),
      .o_axi_arready(axi_arready),
      .o_axi_rid(axi_rid),
      .o_axi_rdata(axi_rdata),
      .o_axi_rresp(axi_rresp),
      .o_axi_rlast(axi_rlast),
      .o_axi_rvalid(axi_rvalid),
      .i_axi_rready(axi_rready)
  );

  // axi stalls seen at the ports since the last clear
  wire perf_clear = psel && penable && pwrite && pready &&
      paddr[APB_ADDR_W-1:2] == PERF_CTRL[APB_ADDR_W-1:2] && pwdata[0];

  bnt_stall_count u_stall (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(perf_clear),
      .i_valid({axi_bvalid, axi_wvalid, axi_awvalid, axi_rvalid, axi_arvalid}),
      .i_ready({axi_bready, axi_wready, axi_awready, axi_rready, axi_arready})
  );

  // scoreboard
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned line_number = 0;
  int unsigned tb_errors = 0;

  function automatic void pass_check();
    passed++;
  endfunction

  function automatic void fail_check(string detail);
    failed++;
    $display("tb: line %0d: %s", line_number, detail);
  endfunction

  function automatic int unsigned total_failed();
    return failed + tb_errors + u_apb.protocol_errors + u_mem.protocol_errors;
  endfunction

  function automatic void report();
    $display("tb: %0d passed, %0d failed", passed, total_failed());
  endfunction

  task automatic finish_run();
    report();
    if (total_failed() > 0 || passed == 0) $fatal(1, "run failed");
    $finish;
  endtask

  // watchdog
  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      failed++;
      $display("tb: line %0d: watchdog expired at cycle %0d", line_number, cycle);
      report();
      $fatal(1, "watchdog");
    end
  end

  // progress of long runs
  longint unsigned progress_cycles = 0;
  longint unsigned progress_left = 0;
  always @(posedge clk) begin
    if (progress_cycles != 0) begin
      if (progress_left <= 1) begin
        $display("progress cycle %0d", cycle);
        $fflush();
        progress_left <= progress_cycles;
      end else begin
        progress_left <= progress_left - 1;
      end
    end
  end

  // script commands, each called just after a rising edge and returning just after one
  task automatic apb_write(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data);
    logic slverr;
    u_apb.write(offset, data, slverr);
    if (slverr) $display("tb: line %0d: apbw %h answered with PSLVERR (note)", line_number, offset);
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] offset, output logic [APB_DATA_W-1:0] data);
    logic slverr;
    u_apb.read(offset, data, slverr);
    if (slverr) $display("tb: line %0d: apbr %h answered with PSLVERR (note)", line_number, offset);
  endtask

  task automatic apb_check(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] expect_value,
                           logic [APB_DATA_W-1:0] mask);
    logic [APB_DATA_W-1:0] value;
    apb_read(offset, value);
    if ((value & mask) === (expect_value & mask)) pass_check();
    else
      fail_check($sformatf("apbr %h expected %h seen %h mask %h", offset, expect_value, value,
                           mask));
  endtask

  task automatic apb_poll(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] expect_value,
                          logic [APB_DATA_W-1:0] mask, longint unsigned limit);
    logic [APB_DATA_W-1:0] value;
    cycle_t start = cycle;
    forever begin
      apb_read(offset, value);
      if ((value & mask) === (expect_value & mask)) begin
        pass_check();
        return;
      end
      if (cycle - start >= limit) begin
        fail_check($sformatf("poll %h expected %h seen %h mask %h after %0d cycles", offset,
                             expect_value, value, mask, cycle - start));
        return;
      end
    end
  endtask

  task automatic wait_irq(logic level, longint unsigned limit);
    cycle_t start = cycle;
    while (irq !== level && cycle - start < limit) @(posedge clk);
    if (irq === level) pass_check();
    else fail_check($sformatf("irq expected %0d seen %b after %0d cycles", level, irq, limit));
  endtask

  task automatic wait_status(int unsigned count, longint unsigned limit);
    cycle_t start = cycle;
    while (u_mem.status_count < count && cycle - start < limit) @(posedge clk);
    if (u_mem.status_count >= count) pass_check();
    else
      fail_check($sformatf("statwait expected %0d status writes seen %0d after %0d cycles", count,
                           u_mem.status_count, limit));
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n_nxt = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n_nxt = 1'b1;
  endtask

  function automatic void check_beat(addr_t addr, beat_t expect_value, beat_t mask);
    beat_t value = u_mem.peek(addr);
    if ((value & mask) === (expect_value & mask)) pass_check();
    else
      fail_check($sformatf("check %h expected %h seen %h mask %h", addr, expect_value & mask,
                           value & mask, mask));
  endfunction

  function automatic void check_beat_any(addr_t addr, beat_t mask, beat_t first, beat_t second);
    beat_t value = u_mem.peek(addr);
    if ((value & mask) === (first & mask) || (value & mask) === (second & mask)) pass_check();
    else
      fail_check($sformatf("checkany %h expected %h or %h seen %h mask %h", addr, first & mask,
                           second & mask, value & mask, mask));
  endfunction

  function automatic void check_period(int unsigned first, int unsigned last,
                                       longint unsigned limit);
    longint unsigned period;
    if (last <= first || last >= u_mem.status_cycles.size()) begin
      fail_check($sformatf("period %0d to %0d needs %0d status writes, %0d completed", first, last,
                           last + 1, u_mem.status_cycles.size()));
      return;
    end
    period = (u_mem.status_cycles[last] - u_mem.status_cycles[first]) /
        (cycle_t'(last) - cycle_t'(first));
    $display("period %0d", period);
    if (period <= limit) pass_check();
    else fail_check($sformatf("period expected at most %0d seen %0d", limit, period));
  endfunction

  // bus traffic
  task automatic wait_access(int unsigned count, longint unsigned limit);
    cycle_t start = cycle;
    while (u_mem.watch_hits < count && cycle - start < limit) @(posedge clk);
    if (u_mem.watch_hits >= count) pass_check();
    else
      fail_check($sformatf("waitacc expected %0d bursts on %h to %h seen %0d after %0d cycles",
                           count, u_mem.watch_lo, u_mem.watch_hi, u_mem.watch_hits, limit));
  endtask

  // 64-bit counters, read HI, LO, HI
  task automatic read_counter(logic [APB_ADDR_W-1:0] offset, output logic [63:0] value);
    logic [APB_DATA_W-1:0] high;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] again;
    apb_read(offset + 12'h4, high);
    apb_read(offset, low);
    apb_read(offset + 12'h4, again);
    if (again != high) apb_read(offset, low);
    value = {again, low};
  endtask

  // Compare every stall counter with the testbench's count. The bus must be idle, so a count
  // that moves during the reads fails the check instead of being compared at some skew.
  task automatic check_stalls(longint unsigned min_stalls);
    string names[STALL_CHANNELS] = '{"ar", "r", "aw", "w", "b"};
    logic [63:0] expected[STALL_CHANNELS];
    logic [63:0] seen[STALL_CHANNELS];
    bit moved = 1'b0;
    longint difference;

    foreach (expected[channel]) expected[channel] = u_stall.count_r[channel];
    foreach (seen[channel])
      read_counter(PERF_STALL_AR_LO + PERF_STALL_STRIDE * APB_ADDR_W'(channel), seen[channel]);
    foreach (expected[channel]) if (u_stall.count_r[channel] != expected[channel]) moved = 1'b1;
    if (moved) begin
      fail_check("stallcheck: stall counts moved while the counters were read, bus not idle");
      return;
    end

    foreach (seen[channel]) begin
      $display("show stall_%s testbench %0d block %0d", names[channel], expected[channel],
               seen[channel]);
      difference = $signed(seen[channel] - expected[channel]);
      if (seen[channel] === expected[channel]) pass_check();
      else
        fail_check($sformatf("stall %s expected %0d seen %0d (block minus testbench %0d)",
                             names[channel], expected[channel], seen[channel], difference));
    end

    // the memory stalls AR, AW and W, so a run too short to stall them tests nothing
    foreach (expected[channel]) begin
      if (min_stalls > 0 && (channel == STALL_AR || channel == STALL_AW || channel == STALL_W))
      begin
        if (expected[channel] >= min_stalls) pass_check();
        else
          fail_check($sformatf("stallcheck: %0d %s stalls since the clear, at least %0d needed",
                               expected[channel], names[channel], min_stalls));
      end
    end
  endtask

  // an access expected to end with the given PSLVERR, reading zero when it does
  task automatic check_slverr(logic write, logic [APB_ADDR_W-1:0] offset,
                              logic [APB_DATA_W-1:0] data, logic expect_slverr);
    logic [APB_DATA_W-1:0] value;
    logic slverr;
    if (write) u_apb.write(offset, data, slverr);
    else u_apb.read(offset, value, slverr);
    if (slverr !== expect_slverr)
      fail_check($sformatf("apberr %s %h expected PSLVERR %0d seen %b", write ? "w" : "r", offset,
                           expect_slverr, slverr));
    else if (!write && slverr && value !== '0)
      fail_check($sformatf("apberr r %h with PSLVERR read %h, expected 0", offset, value));
    else pass_check();
  endtask

  // a write to a read-only register leaves the value read before it
  task automatic check_read_only(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] value_before;
    logic [APB_DATA_W-1:0] value_after;
    apb_read(offset, value_before);
    apb_write(offset, data);
    apb_read(offset, value_after);
    if (value_after === value_before) pass_check();
    else
      fail_check($sformatf("rocheck %h: read %h, wrote %h, read %h", offset, value_before, data,
                           value_after));
  endtask

  // Lane utilization of the last job. The window is taken from the memory's handshakes of the
  // descriptor fetch and of the status write response, and can differ from PERF_CYCLES by a few
  // cycles.
  task automatic check_utilization(longint unsigned min_percent);
    logic [63:0] lane_ops;
    cycle_t window;
    real percent;
    read_counter(PERF_LANE_OPS_LO, lane_ops);
    if (u_mem.fetch_cycles.size() == 0 || u_mem.status_cycles.size() == 0 ||
        u_mem.status_cycles[$] <= u_mem.fetch_cycles[$]) begin
      fail_check("utilization needs a descriptor fetch followed by a status write");
      return;
    end
    window  = u_mem.status_cycles[$] - u_mem.fetch_cycles[$];
    percent = 100.0 * real'(lane_ops) / (real'(LANES) * real'(window));
    $display("show lane_utilization %0.2f%% (%0d lane ops in %0d cycles)", percent, lane_ops,
             window);

    // no lane works before the descriptor arrives or after the status write, so more lane ops
    // than the window holds means the counter, or its clear, is wrong
    if ($isunknown(lane_ops) || lane_ops > 64'(LANES) * 64'(window))
      fail_check($sformatf("utilization: PERF_LANE_OPS %0d does not fit %0d lanes in %0d cycles",
                           lane_ops, LANES, window));
    else if (percent >= real'(min_percent)) pass_check();
    else
      fail_check($sformatf("utilization expected at least %0d%% seen %0.2f%%", min_percent,
                           percent));
  endtask

  // seeded vectors, the same sequence as dv/model/long_case.py
  function automatic logic [63:0] splitmix(logic [63:0] state);
    logic [63:0] mixed = state + GOLDEN;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic logic [SLOT_BITS-1:0] seeded_element(logic [31:0] seed, logic [31:0] index);
    logic [SLOT_BITS-1:0] value;
    for (int word = 0; word < SLOT_BITS / 64; word++) begin
      value[word*64+:64] = splitmix({seed, index[29:0], 2'(word)});
    end
    value = value & ((SLOT_BITS'(1) << FIELD_W) - 1);
    return value % MODULUS;
  endfunction

  function automatic void fill_seeded(addr_t base, longint unsigned count, logic [31:0] seed);
    for (longint unsigned i = 0; i < count; i++) begin
      addr_t addr = base + addr_t'(i << SLOT_SHIFT);
      beat_t beat = u_mem.peek(addr);
      beat[addr[BEAT_SHIFT-1]*SLOT_BITS+:SLOT_BITS] = seeded_element(seed, 32'(i));
      u_mem.preload(addr, beat);
    end
  endfunction

  function automatic void check_seeded(addr_t base, longint unsigned count, logic [31:0] seed);
    longint unsigned mismatches = 0;
    for (longint unsigned i = 0; i < count; i++) begin
      addr_t addr = base + addr_t'(i << SLOT_SHIFT);
      beat_t beat = u_mem.peek(addr);
      logic [SLOT_BITS-1:0] value = beat[addr[BEAT_SHIFT-1]*SLOT_BITS+:SLOT_BITS];
      logic [SLOT_BITS-1:0] expect_value = seeded_element(seed, 32'(i));
      if (value !== expect_value) begin
        if (mismatches < longint'(REPORTED_MISMATCHES))
          $display("tb: line %0d: element %0d at %h expected %h seen %h", line_number, i, addr,
                   expect_value, value);
        mismatches++;
      end
    end
    if (mismatches == 0) pass_check();
    else fail_check($sformatf("checkfill %h: %0d of %0d elements differ", base, mismatches, count));
  endfunction

  // vectors from a file, one element a line in hex
  function automatic void load_file(addr_t base, longint unsigned count, string path);
    int file = $fopen(path, "r");
    logic [SLOT_BITS-1:0] value;
    if (file == 0) begin
      fail_check({"loadfile: cannot open ", path});
      return;
    end
    for (longint unsigned i = 0; i < count; i++) begin
      addr_t addr = base + addr_t'(i << SLOT_SHIFT);
      beat_t beat = u_mem.peek(addr);
      if ($fscanf(file, "%h", value) != 1) begin
        fail_check($sformatf("loadfile %s: %0d of %0d elements read", path, i, count));
        break;
      end
      beat[addr[BEAT_SHIFT-1]*SLOT_BITS+:SLOT_BITS] = value;
      u_mem.preload(addr, beat);
    end
    $fclose(file);
  endfunction

  function automatic void check_file(addr_t base, longint unsigned count, string path);
    int file = $fopen(path, "r");
    longint unsigned mismatches = 0;
    logic [SLOT_BITS-1:0] expect_value;
    if (file == 0) begin
      fail_check({"checkfile: cannot open ", path});
      return;
    end
    for (longint unsigned i = 0; i < count; i++) begin
      addr_t addr = base + addr_t'(i << SLOT_SHIFT);
      beat_t beat = u_mem.peek(addr);
      logic [SLOT_BITS-1:0] value = beat[addr[BEAT_SHIFT-1]*SLOT_BITS+:SLOT_BITS];
      if ($fscanf(file, "%h", expect_value) != 1) begin
        $fclose(file);
        fail_check($sformatf("checkfile %s: %0d of %0d elements read", path, i, count));
        return;
      end
      if (value !== expect_value) begin
        if (mismatches < longint'(REPORTED_MISMATCHES))
          $display("tb: line %0d: element %0d at %h expected %h seen %h", line_number, i, addr,
                   expect_value, value);
        mismatches++;
      end
    end
    $fclose(file);
    if (mismatches == 0) pass_check();
    else fail_check($sformatf("checkfile %h: %0d of %0d elements differ", base, mismatches, count));
  endfunction

  function automatic bit aligned(addr_t addr);
    return addr[BEAT_SHIFT-1:0] == '0;
  endfunction

  // write ordering rules, each written to on both sides and never broken
  function automatic void check_orders();
    if (u_mem.order_rules.size() == 0) fail_check("ordercheck: no order rule set");
    foreach (u_mem.order_rules[i]) begin
      order_rule_t rule = u_mem.order_rules[i];
      $display(
          "show order_%h_%h first %0d writes, last response %0d, later %0d writes, first at %0d, violations %0d",
          rule.first_lo, rule.later_lo, rule.first_writes, rule.first_done, rule.later_writes,
          rule.later_start, rule.violations);
      if (rule.violations != 0)
        fail_check($sformatf(
            "ordercheck: %0d cycles with a write out of order between %h (first) and %h (later)",
            rule.violations, rule.first_lo, rule.later_lo));
      else if (rule.first_writes == 0 || rule.later_writes == 0)
        fail_check($sformatf(
            "ordercheck: %0d writes to %h and %0d to %h, so the order was not exercised",
            rule.first_writes, rule.first_lo, rule.later_writes, rule.later_lo));
      else pass_check();
    end
    u_mem.order_rules.delete();
  endfunction

  // The status of a job with several failing bursts names the burst whose error response the
  // block took first. The memory's log gives that burst, and the model gives the status word
  // expected for each failing range.
  function automatic void check_first_error(addr_t desc, bit overtake, const ref bit writes[$],
                                            const ref addr_t lows[$], const ref addr_t highs[$],
                                            const ref logic [31:0] statuses[$]);
    int first = -1;
    int matched = -1;
    int earlier = 0;
    int seen = 0;
    beat_t beat = u_mem.peek(desc);
    logic [31:0] status = beat[63:32];
    addr_t err_addr = beat[127:64];

    foreach (u_mem.error_events[i]) begin
      error_event_t event_entry = u_mem.error_events[i];
      foreach (lows[c]) begin
        if (event_entry.write == writes[c] &&
            u_mem.touches(event_entry.addr, event_entry.len, lows[c], highs[c])) begin
          $display("show error_response %s %h len %0d resp %0d issued %0d arrived %0d",
                   event_entry.write ? "write" : "read", event_entry.addr, event_entry.len,
                   event_entry.resp, event_entry.issued, event_entry.arrived);
          seen++;
          if (first < 0) begin
            first   = i;
            matched = c;
          end else if (event_entry.issued < u_mem.error_events[first].issued) begin
            earlier++;
          end
          break;
        end
      end
    end

    if (first < 0) begin
      fail_check($sformatf("errfirst %h: no error response on the job's failing ranges", desc));
      return;
    end
    if (status === statuses[matched] && err_addr === u_mem.error_events[first].addr) pass_check();
    else
      fail_check($sformatf(
          "errfirst %h: expected status %h ERR_ADDR %h (first error response) seen %h %h", desc,
          statuses[matched], u_mem.error_events[first].addr, status, err_addr));
    if (!overtake) return;
    if (earlier > 0) pass_check();
    else
      fail_check($sformatf(
          "errfirst %h: %0d error responses, none requested before the first to arrive", desc,
          seen));
  endfunction

  // script parsing
  function automatic string tokens_text(const ref string tokens[$]);
    string text = "";
    foreach (tokens[i]) text = i == 0 ? tokens[i] : {text, " ", tokens[i]};
    return text;
  endfunction

  function automatic void split(string text, ref string tokens[$]);
    string token = "";
    tokens.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == CARRIAGE_RETURN) begin
        if (token.len() > 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(text[i])};
      end
    end
    if (token.len() > 0) tokens.push_back(token);
  endfunction

  function automatic bit parse_hex(string token, int width, output beat_t value);
    logic [3:0] digit;
    value = '0;
    if (token.len() == 0 || token.len() > AXI_DATA_W / 4) return 1'b0;
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] >= "0" && token[i] <= "9") digit = 4'(int'(token[i]) - int'("0"));
      else if (token[i] >= "a" && token[i] <= "f") digit = 4'(int'(token[i]) - int'("a") + 10);
      else if (token[i] >= "A" && token[i] <= "F") digit = 4'(int'(token[i]) - int'("A") + 10);
      else return 1'b0;
      value = {value[AXI_DATA_W-5:0], digit};
    end
    return width >= AXI_DATA_W || (value >> width) == '0;
  endfunction

  function automatic bit parse_dec(string token, output longint unsigned value);
    value = 0;
    if (token.len() == 0 || token.len() > 18) return 1'b0;
    for (int i = 0; i < token.len(); i++) begin
      if (token[i] < "0" || token[i] > "9") return 1'b0;
      value = value * 10 + longint'(int'(token[i]) - int'("0"));
    end
    return 1'b1;
  endfunction

  // one script line, done on end
  task automatic run_line(string text, output bit done);
    string tokens[$];
    string command;
    bit ok;
    beat_t hex[5];
    longint unsigned number[5];
    logic [APB_DATA_W-1:0] value;

    done = 1'b0;
    split(text, tokens);
    if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") return;
    command = tokens[0];

    case (command)
      "config": begin
        hex[1] = '0;
        ok = tokens.size() == 6 || tokens.size() == 7 && parse_hex(tokens[6], 1, hex[1]);
        for (int i = 0; i < 5 && ok; i++) begin
          if (i == 3) ok = parse_hex(tokens[i+1], 1, hex[0]);
          else ok = parse_dec(tokens[i+1], number[i]);
        end
        if (!ok || number[2] > 100) fail_check({"bad line: ", tokens_text(tokens)});
        else
          u_mem.configure(int'(number[0]), int'(number[1]), int'(number[2]), hex[0][0],
                          int'(number[4]), hex[1][0]);
      end

      "mem": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_DATA_W, hex[1]) && aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.preload(addr_t'(hex[0]), hex[1]);
      end

      "apbw": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apb_write(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]));
      end

      "apbr": begin
        ok = tokens.size() == 4 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]) && parse_hex(tokens[3], APB_DATA_W, hex[2]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apb_check(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]), APB_DATA_W'(hex[2]));
      end

      "show": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          apb_read(APB_ADDR_W'(hex[0]), value);
          $display("show %s %0d", tokens[2], value);
        end
      end

      "poll": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]) && parse_hex(tokens[3], APB_DATA_W, hex[2]) &&
            parse_dec(tokens[4], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apb_poll(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]), APB_DATA_W'(hex[2]), number[0]);
      end

      "irq": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], 1, hex[0]) &&
            parse_dec(tokens[2], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else wait_irq(hex[0][0], number[0]);
      end

      "idle": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else repeat (int'(number[0])) @(posedge clk);
      end

      "check": begin
        ok = tokens.size() == 4 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_DATA_W, hex[1]) && parse_hex(tokens[3], AXI_DATA_W, hex[2]) &&
            aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_beat(addr_t'(hex[0]), hex[1], hex[2]);
      end

      "checkany": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_DATA_W, hex[1]) && parse_hex(tokens[3], AXI_DATA_W, hex[2]) &&
            parse_hex(tokens[4], AXI_DATA_W, hex[3]) && aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_beat_any(addr_t'(hex[0]), hex[1], hex[2], hex[3]);
      end

      "err": begin
        number[0] = 0;
        number[1] = 0;
        ok = tokens.size() >= 5 && tokens.size() <= 7 &&
            parse_hex(tokens[1], AXI_ADDR_W, hex[0]) && parse_hex(tokens[2], AXI_ADDR_W, hex[1]) &&
            (tokens[3] == "r" || tokens[3] == "w") && parse_hex(tokens[4], AXI_RESP_W, hex[2]) &&
            (resp_t'(hex[2]) == AXI_RESP_SLVERR || resp_t'(hex[2]) == AXI_RESP_DECERR) &&
            (tokens.size() < 6 || parse_dec(tokens[5], number[0])) &&
            (tokens.size() < 7 || parse_dec(tokens[6], number[1]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else
          u_mem.add_error(addr_t'(hex[0]), addr_t'(hex[1]), tokens[3] == "w", resp_t'(hex[2]),
                          int'(number[0]), int'(number[1]));
      end

      "delay": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[1]) && (tokens[3] == "r" || tokens[3] == "w") &&
            parse_dec(tokens[4], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else
          u_mem.add_delay(addr_t'(hex[0]), addr_t'(hex[1]), tokens[3] == "w", int'(number[0]));
      end

      "delayclear": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.clear_delays();
      end

      "wrorder": begin
        ok = tokens.size() == 5;
        for (int i = 0; i < 4 && ok; i++) ok = parse_hex(tokens[i+1], AXI_ADDR_W, hex[i]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else
          u_mem.add_order(addr_t'(hex[0]), addr_t'(hex[1]), addr_t'(hex[2]), addr_t'(hex[3]));
      end

      "ordercheck": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else check_orders();
      end

      "errlog": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.clear_error_events();
      end

      "errfirst": begin
        bit writes[$];
        addr_t lows[$];
        addr_t highs[$];
        logic [31:0] statuses[$];
        ok = tokens.size() >= 8 && (tokens.size() - 4) % 4 == 0 &&
            parse_hex(tokens[1], AXI_ADDR_W, hex[0]) && aligned(addr_t'(hex[0])) &&
            parse_hex(tokens[2], 1, hex[1]) && parse_dec(tokens[3], number[0]) &&
            number[0] == longint'(tokens.size()) / 4 - 1;
        for (int i = 4; i + 3 < tokens.size() && ok; i += 4) begin
          ok = (tokens[i] == "r" || tokens[i] == "w") &&
              parse_hex(tokens[i+1], AXI_ADDR_W, hex[2]) &&
              parse_hex(tokens[i+2], AXI_ADDR_W, hex[3]) &&
              parse_hex(tokens[i+3], APB_DATA_W, hex[4]);
          writes.push_back(tokens[i] == "w");
          lows.push_back(addr_t'(hex[2]));
          highs.push_back(addr_t'(hex[3]));
          statuses.push_back(32'(hex[4]));
        end
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_first_error(addr_t'(hex[0]), hex[1][0], writes, lows, highs, statuses);
      end

      "watch": begin
        ok = tokens.size() == 4 && (tokens[1] == "r" || tokens[1] == "w") &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[0]) && parse_hex(tokens[3], AXI_ADDR_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.watch(addr_t'(hex[0]), addr_t'(hex[1]), tokens[1] == "w");
      end

      "waitacc": begin
        ok = tokens.size() == 3 && parse_dec(tokens[1], number[0]) &&
            parse_dec(tokens[2], number[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else wait_access(int'(number[0]), number[1]);
      end

      "watchcount": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else if (longint'(u_mem.watch_hits) == number[0]) pass_check();
        else
          fail_check($sformatf("watchcount expected %0d bursts on %h to %h seen %0d", number[0],
                               u_mem.watch_lo, u_mem.watch_hi, u_mem.watch_hits));
      end

      "arhold": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.hold(addr_t'(hex[0]), addr_t'(hex[1]));
      end

      "arfree": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.release_hold();
      end

      "region": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[1]) && aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.add_region(addr_t'(hex[0]), addr_t'(hex[1]));
      end

      "fill", "checkfill": begin
        ok = tokens.size() == 4 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_dec(tokens[2], number[0]) && parse_dec(tokens[3], number[1]) &&
            (addr_t'(hex[0]) & ((addr_t'(1) << SLOT_SHIFT) - 1)) == '0;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else if (command == "fill") fill_seeded(addr_t'(hex[0]), number[0], 32'(number[1]));
        else check_seeded(addr_t'(hex[0]), number[0], 32'(number[1]));
      end

      "loadfile", "checkfile": begin
        ok = tokens.size() == 4 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_dec(tokens[2], number[0]) &&
            (addr_t'(hex[0]) & ((addr_t'(1) << SLOT_SHIFT) - 1)) == '0;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else if (command == "loadfile") load_file(addr_t'(hex[0]), number[0], tokens[3]);
        else check_file(addr_t'(hex[0]), number[0], tokens[3]);
      end

      "show64": begin
        logic [63:0] counter;
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          read_counter(APB_ADDR_W'(hex[0]), counter);
          $display("show %s %0d", tokens[2], counter);
        end
      end

      "utilization": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]) && number[0] <= 100;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_utilization(number[0]);
      end

      "stallcheck": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_stalls(number[0]);
      end

      "apberr": begin
        ok = tokens.size() == 5 && (tokens[1] == "r" || tokens[1] == "w") &&
            parse_hex(tokens[2], APB_ADDR_W, hex[0]) && parse_hex(tokens[3], APB_DATA_W, hex[1]) &&
            parse_hex(tokens[4], 1, hex[2]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_slverr(tokens[1] == "w", APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]), hex[2][0]);
      end

      "rocheck": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_read_only(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]));
      end

      "errclear": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.clear_errors();
      end

      "reset": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]) && number[0] > 0;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apply_reset(int'(number[0]));
      end

      "statwait": begin
        ok = tokens.size() == 3 && parse_dec(tokens[1], number[0]) &&
            parse_dec(tokens[2], number[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else wait_status(int'(number[0]), number[1]);
      end

      "period": begin
        ok = tokens.size() == 4 && parse_dec(tokens[1], number[0]) &&
            parse_dec(tokens[2], number[1]) && parse_dec(tokens[3], number[2]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_period(int'(number[0]), int'(number[1]), number[2]);
      end

      "cycles": begin
        if (tokens.size() != 2) fail_check({"bad line: ", tokens_text(tokens)});
        else $display("cycles %s %0d", tokens[1], cycle);
      end

      "end": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        done = 1'b1;
      end

      default: fail_check({"unknown command: ", tokens_text(tokens)});
    endcase
  endtask

  // main sequence
  initial begin : main
    string path;
    string text;
    int file;
    int characters;
    bit done;

    if ($value$plusargs("max_cycles=%d", max_cycles) && max_cycles == 0)
      max_cycles = DEFAULT_MAX_CYCLES;
    void'($value$plusargs("progress=%d", progress_cycles));
    if (!$value$plusargs("script=%s", path)) begin
      $display("tb: no +script=<path> given");
      report();
      $fatal(1, "no script");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("tb: cannot open %s", path);
      report();
      $fatal(1, "no script");
    end

    repeat (START_RESET_CYCLES) @(posedge clk);
    rst_n_nxt = 1'b1;

    done = 1'b0;
    while (!done) begin
      characters = $fgets(text, file);
      if (characters <= 0) break;
      line_number++;
      run_line(text, done);
    end
    $fclose(file);
    finish_run();
  end

`ifdef BNT_NETLIST
  // control outputs known out of reset
  localparam int REPORTED_UNKNOWNS = 4;

  wire [7:0] control_outputs = {
    pready, pslverr, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, irq
  };
  logic rst_n_last = 1'b0;
  int unsigned reset_exits = 0;
  int unsigned unknown_cycles = 0;

  always @(posedge clk) begin
    rst_n_last <= rst_n;
    if (rst_n && !rst_n_last) begin
      reset_exits++;
      if (!$isunknown(control_outputs)) pass_check();
      else
        fail_check($sformatf("control outputs unknown leaving reset %0d: %b", reset_exits,
                             control_outputs));
    end else if (rst_n && $isunknown(control_outputs)) begin
      tb_errors++;
      if (unknown_cycles++ < REPORTED_UNKNOWNS)
        $display("tb: cycle %0d: control outputs unknown: %b", cycle, control_outputs);
    end
  end
`endif

  // interrupt during reset
  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else begin
    tb_errors++;
    $error("irq high during reset");
  end

endmodule
