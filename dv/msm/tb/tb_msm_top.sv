module tb_msm_top #(
    parameter int FIELD_W = 384,
    parameter logic [383:0] MODULUS = 384'h1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab,
    parameter int CURVE_B = 4,
    parameter logic [255:0] SCALAR_MODULUS = 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001,
    parameter int WINDOW_BITS = 10,
    parameter int WINDOWS_PER_PASS = 4,
    parameter int REDUCE_SEGMENTS = 16
);
  import bnt_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int START_RESET_CYCLES = 8;
  localparam byte CARRIAGE_RETURN = 8'h0d;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 2_000_000;

  // memory traffic of this block
  localparam int MSM_MAX_BURST = 32;
  localparam int MSM_DESC_SHIFT = 6;
  localparam int MSM_DESC_BEATS = 1;
  localparam logic [AXI_STRB_W-1:0] MSM_STRB_STATUS = 64'h0000_0000_000f_fff0;
  localparam int RESULT_BEATS = 3;
  localparam int RESULT_SHIFT = 8;

  // point and result layout
  localparam int COORD_W = 384;
  localparam int WIDE_W = 2 * COORD_W;
  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // registers
  localparam logic [APB_ADDR_W-1:0] JERR_INFO = 12'h0b0;
  localparam logic [APB_ADDR_W-1:0] JERR_ADDR_LO = 12'h0b4;
  localparam logic [APB_ADDR_W-1:0] JERR_ADDR_HI = 12'h0b8;

  // descriptor fields
  localparam int STATUS_LSB = 32;
  localparam int ERR_ADDR_LSB = 64;
  localparam int ERR_INDEX_LSB = 128;
  localparam int CODE_AXI_ERROR = 4;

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

`ifdef BNT_NETLIST
  bnt_msm_top u_dut (
`else
  bnt_msm_top #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .CURVE_B(CURVE_B),
      .SCALAR_MODULUS(SCALAR_MODULUS),
      .WINDOW_BITS(WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS(REDUCE_SEGMENTS)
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

  bnt_axi_mem #(
      .MAX_BURST(MSM_MAX_BURST),
      .DESC_ALIGN_SHIFT(MSM_DESC_SHIFT),
      .DESC_BEATS(MSM_DESC_BEATS),
      .STATUS_STRB(MSM_STRB_STATUS)
  ) u_mem (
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
  string script_dir = "";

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

  // Traffic rules of this block that the memory model does not know: the ID split between
  // descriptor fetches and data reads, and the shape of the result and status writes.
  addr_t ring_lo = '1;
  addr_t ring_hi = '0;
  addr_t guard_lo[$];
  addr_t guard_hi[$];
  bit guard_write[$];
  len_t write_lens[$];
  int unsigned write_beat = 0;
  // AXI lets a write beat arrive before its address, so such beats wait here for their burst
  strb_t early_strbs[$];
  bit early_lasts[$];
  bit job_in_flight = 1'b0;
  int unsigned results_open = 0;
  localparam int REPORTED_TRAFFIC_ERRORS = 8;
  int unsigned traffic_errors = 0;

  function automatic void traffic_error(string detail);
    tb_errors++;
    if (traffic_errors++ < REPORTED_TRAFFIC_ERRORS) $display("tb: cycle %0d: %s", cycle, detail);
  endfunction

  // a write beat against the oldest burst whose beats are not all seen
  function automatic void check_write_beat(strb_t strb, bit last);
    strb_t expect_strb = write_lens[0] == '0 ? MSM_STRB_STATUS : STRB_ALL;
    if (strb != expect_strb)
      traffic_error($sformatf("write beat %0d of a %0d-beat burst with strobes %h", write_beat,
                              write_lens[0] + 1, strb));
    if (last) begin
      void'(write_lens.pop_front());
      write_beat = 0;
    end else begin
      write_beat++;
    end
  endfunction

  always @(posedge clk) begin
    bit in_ring;
    bit status;
    if (!rst_n) begin
      write_lens.delete();
      write_beat = 0;
      early_strbs.delete();
      early_lasts.delete();
      job_in_flight = 1'b0;
      results_open = 0;
    end else begin
      // one job at a time, and the next descriptor fetched after the last status write
      if (axi_arvalid && axi_arready && axi_arid == DESC_FETCH_ID) begin
        if (job_in_flight)
          traffic_error($sformatf("descriptor fetch %h before the last job's status write ended",
                                  axi_araddr));
        job_in_flight = 1'b1;
      end
      if (axi_rvalid && axi_rready && axi_rid == DESC_FETCH_ID && axi_rresp != AXI_RESP_OKAY)
        job_in_flight = 1'b0;
      if (axi_bvalid && axi_bready) begin
        if (u_mem.bstatus_r) job_in_flight = 1'b0;
        else if (results_open > 0) results_open--;
      end
      if (axi_awvalid && axi_awaddr >= ring_lo && axi_awaddr <= ring_hi && results_open != 0)
        traffic_error($sformatf("status write %h before the result write's response", axi_awaddr));

      if (axi_arvalid && axi_arready) begin
        in_ring = axi_araddr >= ring_lo && axi_araddr <= ring_hi;
        if (in_ring != (axi_arid == DESC_FETCH_ID))
          traffic_error($sformatf("read %h len %0d with ARID %0d, and the ring is %h to %h",
                                  axi_araddr, axi_arlen, axi_arid, ring_lo, ring_hi));
        foreach (guard_lo[i]) begin
          if (!guard_write[i] && u_mem.touches(axi_araddr, axi_arlen, guard_lo[i], guard_hi[i]))
            traffic_error($sformatf("read %h len %0d touches the guarded range %h to %h",
                                    axi_araddr, axi_arlen, guard_lo[i], guard_hi[i]));
        end
      end
      if (axi_awvalid && axi_awready) begin
        status = axi_awaddr >= ring_lo && axi_awaddr <= ring_hi;
        if (status ? axi_awlen != 0 || axi_awaddr[MSM_DESC_SHIFT-1:0] != '0 :
            axi_awlen != len_t'(RESULT_BEATS - 1) || axi_awaddr[RESULT_SHIFT-1:0] != '0)
          traffic_error($sformatf("write %h len %0d is neither a status nor a result write",
                                  axi_awaddr, axi_awlen));
        foreach (guard_lo[i]) begin
          if (guard_write[i] && u_mem.touches(axi_awaddr, axi_awlen, guard_lo[i], guard_hi[i]))
            traffic_error($sformatf("write %h len %0d touches the guarded range %h to %h",
                                    axi_awaddr, axi_awlen, guard_lo[i], guard_hi[i]));
        end
        write_lens.push_back(axi_awlen);
        if (!status) results_open++;
        while (early_strbs.size() > 0 && write_lens.size() > 0)
          check_write_beat(early_strbs.pop_front(), early_lasts.pop_front());
      end
      if (axi_wvalid && axi_wready) begin
        if (write_lens.size() > 0) begin
          check_write_beat(axi_wstrb, axi_wlast);
        end else begin
          early_strbs.push_back(axi_wstrb);
          early_lasts.push_back(axi_wlast);
        end
      end
    end
  end

  // A descriptor fetch appears on AR no later than the cycle after the APB access that clears
  // CTRL.ENABLE or writes CTRL.ABORT, and never while disabled from reset. A fetch held by AR
  // ready counts from its first cycle.
  localparam logic [APB_ADDR_W-1:0] CTRL = 12'h010;
  wire ctrl_write = psel && penable && pwrite && pready &&
      paddr[APB_ADDR_W-1:2] == CTRL[APB_ADDR_W-1:2];
  bit fetch_stopped = 1'b1;
  cycle_t stop_cycle = '0;
  bit ar_waiting = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_stopped = 1'b1;
      stop_cycle = cycle;
      ar_waiting = 1'b0;
    end else begin
      if (axi_arvalid && !ar_waiting && axi_arid == DESC_FETCH_ID && fetch_stopped &&
          cycle > stop_cycle + 1)
        traffic_error($sformatf("descriptor fetch %h first on AR %0d cycles after fetching stopped",
                                axi_araddr, cycle - stop_cycle));
      ar_waiting = axi_arvalid && !axi_arready;
      if (ctrl_write) begin
        fetch_stopped = !pwdata[0] || pwdata[1];
        stop_cycle = cycle;
      end
    end
  end

  // Read bursts since the last arclear, and the most data reads and distinct read IDs
  // outstanding at once. A burst is open from its AR handshake to its RLAST beat.
  localparam int READ_IDS = 1 << AXI_ID_W;
  addr_t read_log_addr[$];
  len_t read_log_len[$];
  cycle_t read_log_cycle[$];
  int unsigned reads_open = 0;
  int unsigned reads_peak = 0;
  int unsigned ids_peak = 0;
  int unsigned id_open[READ_IDS];

  always @(posedge clk) begin
    int unsigned ids;
    if (!rst_n) begin
      reads_open = 0;
      foreach (id_open[i]) id_open[i] = 0;
    end else begin
      if (axi_rvalid && axi_rready && axi_rlast && axi_rid != DESC_FETCH_ID &&
          id_open[axi_rid] > 0) begin
        id_open[axi_rid]--;
        reads_open--;
      end
      if (axi_arvalid && axi_arready) begin
        read_log_addr.push_back(axi_araddr);
        read_log_len.push_back(axi_arlen);
        read_log_cycle.push_back(cycle);
        if (axi_arid != DESC_FETCH_ID) begin
          id_open[axi_arid]++;
          reads_open++;
        end
      end
      ids = 0;
      foreach (id_open[i]) if (id_open[i] > 0) ids++;
      if (reads_open > reads_peak) reads_peak = reads_open;
      if (ids > ids_peak) ids_peak = ids;
    end
  end

  // ports during reset
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !pready && !axi_arvalid && !axi_awvalid && !axi_wvalid
      && !axi_rready && !axi_bready && !irq)
  else begin
    tb_errors++;
    $error("output high during reset: pready %b arvalid %b awvalid %b wvalid %b rready %b bready %b irq %b",
           $sampled(pready), $sampled(axi_arvalid), $sampled(axi_awvalid), $sampled(axi_wvalid),
           $sampled(axi_rready), $sampled(axi_bready), $sampled(irq));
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

  // script commands, each called just after a rising edge and returning just after one
  task automatic apb_write(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data);
    logic slverr;
    u_apb.write(offset, data, slverr);
    if (slverr) fail_check($sformatf("apbw %h answered with PSLVERR", offset));
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] offset, output logic [APB_DATA_W-1:0] data);
    logic slverr;
    u_apb.read(offset, data, slverr);
    if (slverr) fail_check($sformatf("apbr %h answered with PSLVERR", offset));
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

  task automatic wait_access(int unsigned count, longint unsigned limit);
    cycle_t start = cycle;
    while (u_mem.watch_hits < count && cycle - start < limit) @(posedge clk);
    if (u_mem.watch_hits >= count) pass_check();
    else
      fail_check($sformatf("waitacc expected %0d bursts on %h to %h seen %0d after %0d cycles",
                           count, u_mem.watch_lo, u_mem.watch_hi, u_mem.watch_hits, limit));
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n_nxt = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n_nxt = 1'b1;
  endtask

  // Reset with an APB write held in its access phase throughout, released before reset ends.
  // The register must keep its reset value, since no port accepts a transfer in reset.
  task automatic reset_with_write(logic [APB_ADDR_W-1:0] offset, logic [APB_DATA_W-1:0] data,
                                  int unsigned cycles);
    rst_n_nxt = 1'b0;
    @(posedge clk);
    u_apb.psel_nxt = 1'b1;
    u_apb.penable_nxt = 1'b0;
    u_apb.pwrite_nxt = 1'b1;
    u_apb.paddr_nxt = offset;
    u_apb.pwdata_nxt = data;
    @(posedge clk);
    u_apb.penable_nxt = 1'b1;
    repeat (cycles) @(posedge clk);
    u_apb.psel_nxt = 1'b0;
    u_apb.penable_nxt = 1'b0;
    @(posedge clk);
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

  task automatic check_counter(logic [APB_ADDR_W-1:0] offset, logic [63:0] expect_value,
                               bit at_least);
    logic [63:0] value;
    read_counter(offset, value);
    $display("show counter_%h %0d", offset, value);
    if (at_least ? value >= expect_value : value == expect_value) pass_check();
    else
      fail_check($sformatf("counter %h expected %s%0d seen %0d", offset, at_least ? "at least " :
                           "", expect_value, value));
  endtask

  // Compare every stall counter with the testbench's count. The bus must be idle, so a count
  // that moves during the reads fails the check instead of being compared at some skew.
  task automatic check_stalls(longint unsigned min_stalls);
    string names[STALL_CHANNELS] = '{"ar", "r", "aw", "w", "b"};
    logic [63:0] expected[STALL_CHANNELS];
    logic [63:0] seen[STALL_CHANNELS];
    bit moved = 1'b0;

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
      if (seen[channel] === expected[channel]) pass_check();
      else
        fail_check($sformatf("stall %s expected %0d seen %0d", names[channel], expected[channel],
                             seen[channel]));
    end

    // A job makes only a few writes, so only AR is sure to see stalls, and a run too short to
    // stall it tests nothing.
    foreach (expected[channel]) begin
      if (min_stalls > 0 && channel == STALL_AR) begin
        if (expected[channel] >= min_stalls) pass_check();
        else
          fail_check($sformatf("stallcheck: %0d %s stalls since the clear, at least %0d needed",
                               expected[channel], names[channel], min_stalls));
      end
    end
  endtask

  // cycles of the last job, from its descriptor fetch request to its status write response
  function automatic void report_job_cycles(string label);
    if (u_mem.fetch_cycles.size() == 0 || u_mem.status_cycles.size() == 0 ||
        u_mem.status_cycles[$] <= u_mem.fetch_cycles[$]) begin
      fail_check("jobcycles needs a descriptor fetch followed by a status write");
      return;
    end
    $display("cycles %s %0d", label, u_mem.status_cycles[$] - u_mem.fetch_cycles[$]);
    pass_check();
  endfunction

  task automatic report_rate(string label, logic [APB_ADDR_W-1:0] numerator,
                             logic [APB_ADDR_W-1:0] denominator);
    logic [63:0] top;
    logic [63:0] bottom;
    read_counter(numerator, top);
    read_counter(denominator, bottom);
    if (bottom == 0) begin
      fail_check($sformatf("rate %s: counter %h is zero", label, denominator));
      return;
    end
    $display("show %s %0.4f (%0d / %0d)", label, real'(top) / real'(bottom), top, bottom);
    pass_check();
  endtask

  // The first error response that the block took since the last errlog names the burst, the
  // channel and the response of the job's AXI_ERROR status, and the JERR registers hold the
  // same burst with the job's ring index.
  task automatic check_first_error(addr_t desc, logic [15:0] index);
    beat_t beat = u_mem.peek(desc);
    logic [31:0] status = beat[STATUS_LSB+:32];
    addr_t err_addr = beat[ERR_ADDR_LSB+:64];
    logic [31:0] err_index = beat[ERR_INDEX_LSB+:32];
    logic [31:0] expect_status;
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    error_event_t first;

    if (u_mem.error_events.size() == 0) begin
      fail_check($sformatf("errfirst %h: the block took no error response", desc));
      return;
    end
    first = u_mem.error_events[0];
    $display("show error_response %s %h len %0d resp %0d issued %0d arrived %0d",
             first.write ? "write" : "read", first.addr, first.len, first.resp, first.issued,
             first.arrived);
    expect_status = 32'(CODE_AXI_ERROR) | (32'(first.write) << 4) | (32'(first.resp) << 5);
    if (status === expect_status && err_addr === first.addr && err_index === '0) pass_check();
    else
      fail_check($sformatf(
          "errfirst %h: expected status %h ERR_ADDR %h ERR_INDEX 0 seen %h %h %h", desc,
          expect_status, first.addr, status, err_addr, err_index));

    apb_read(JERR_INFO, info);
    apb_read(JERR_ADDR_LO, addr_lo);
    apb_read(JERR_ADDR_HI, addr_hi);
    if (info === {index, 13'h0, first.resp, first.write} && {addr_hi, addr_lo} === first.addr)
      pass_check();
    else
      fail_check($sformatf("errfirst: JERR_INFO expected %h seen %h, JERR_ADDR expected %h seen %h",
                           {index, 13'h0, first.resp, first.write}, info, first.addr,
                           {addr_hi, addr_lo}));
  endtask

  // read bursts in the log that touch the range
  function automatic void check_read_count(addr_t lo, addr_t hi, longint unsigned low,
                                           longint unsigned high);
    int unsigned count = 0;
    string cycles = "";
    foreach (read_log_addr[i]) begin
      if (u_mem.touches(read_log_addr[i], read_log_len[i], lo, hi)) begin
        count++;
        cycles = {cycles, $sformatf(" %0d", read_log_cycle[i])};
      end
    end
    $display("show reads %h to %h: %0d bursts, at cycles%s", lo, hi, count, cycles);
    if (64'(count) >= low && 64'(count) <= high) pass_check();
    else fail_check($sformatf("arcount %h to %h expected %0d to %0d bursts seen %0d", lo, hi, low,
                              high, count));
  endfunction

  function automatic void check_read_peak(longint unsigned min_ids);
    $display("show read_peak %0d bursts, %0d distinct ids", reads_peak, ids_peak);
    if (64'(ids_peak) >= min_ids) pass_check();
    else fail_check($sformatf("readpeak: at most %0d read ids in use at once, %0d needed", ids_peak,
                              min_ids));
  endfunction

  // modular products for the projective comparison
  function automatic wide_t reduce(wide_t value);
    wide_t modulus = wide_t'(MODULUS);
    for (int shift = WIDE_W - 1; shift >= 0; shift--) begin
      wide_t step = modulus << shift;
      if ((step >> shift) == modulus && value >= step) value = value - step;
    end
    return value;
  endfunction

  function automatic coord_t mul_mod(coord_t a, coord_t b);
    wide_t product = reduce(wide_t'(a)) * reduce(wide_t'(b));
    return coord_t'(reduce(product));
  endfunction

  // The result at addr against the expected point (x, y, z) in any projective representative.
  // Every coordinate must be canonical with nothing set outside its field.
  function automatic void check_point(addr_t addr, coord_t x, coord_t y, coord_t z);
    beat_t beats[RESULT_BEATS];
    coord_t seen[RESULT_BEATS];
    beat_t outside = ~((beat_t'(1) << FIELD_W) - 1);
    bit ok = 1'b1;
    string problem = "";

    for (int i = 0; i < RESULT_BEATS; i++) begin
      beats[i] = u_mem.peek(addr + (addr_t'(i) << BEAT_SHIFT));
      seen[i] = coord_t'(beats[i]);
      if ((beats[i] & outside) != '0) begin
        ok = 1'b0;
        problem = {problem, $sformatf(" beat %0d has bits set above FIELD_W;", i)};
      end
      if (seen[i] >= coord_t'(MODULUS)) begin
        ok = 1'b0;
        problem = {problem, $sformatf(" coordinate %0d is not below the modulus;", i)};
      end
    end

    if (z == '0) begin
      if (seen[2] != '0 || seen[0] != '0) begin
        ok = 1'b0;
        problem = {problem, " expected the identity (X = 0, Z = 0);"};
      end
    end else if (seen[2] == '0) begin
      ok = 1'b0;
      problem = {problem, " Z is 0 where a finite point is expected;"};
    end else begin
      if (mul_mod(seen[0], z) != mul_mod(x, seen[2])) begin
        ok = 1'b0;
        problem = {problem, " X Z' differs from X' Z;"};
      end
      if (mul_mod(seen[1], z) != mul_mod(y, seen[2])) begin
        ok = 1'b0;
        problem = {problem, " Y Z' differs from Y' Z;"};
      end
    end

    if (ok) pass_check();
    else
      fail_check($sformatf("point %h:%s seen X %h Y %h Z %h, expected X %h Y %h Z %h", addr,
                           problem, seen[0], seen[1], seen[2], x, y, z));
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
      value = value * 10 + 64'(token[i] - "0");
    end
    return 1'b1;
  endfunction

  function automatic bit aligned(addr_t addr);
    return addr[BEAT_SHIFT-1:0] == '0;
  endfunction

  // file names in a script are relative to the script's folder
  function automatic string script_path(string name);
    if (name.len() > 0 && name[0] == "/") return name;
    return {script_dir, name};
  endfunction

  // hex numbers, one a line, from a file
  function automatic bit read_hex_file(string name, int width, ref beat_t values[$]);
    int file = $fopen(script_path(name), "r");
    string text;
    string tokens[$];
    beat_t value;
    values.delete();
    if (file == 0) return 1'b0;
    while ($fgets(text, file) > 0) begin
      split(text, tokens);
      if (tokens.size() == 0) continue;
      if (tokens.size() != 1 || !parse_hex(tokens[0], width, value)) begin
        $fclose(file);
        return 1'b0;
      end
      values.push_back(value);
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // beats from a hex file to consecutive addresses
  function automatic void load_file(addr_t addr, string name);
    beat_t values[$];
    if (!read_hex_file(name, AXI_DATA_W, values) || values.size() == 0) begin
      fail_check($sformatf("load: cannot read beats from %s", script_path(name)));
      return;
    end
    foreach (values[i]) u_mem.preload(addr + (addr_t'(i) << BEAT_SHIFT), values[i]);
  endfunction

  // the expected point, X, Y and Z a line each
  function automatic void check_point_file(addr_t addr, string name);
    beat_t values[$];
    if (!read_hex_file(name, COORD_W, values) || values.size() != RESULT_BEATS) begin
      fail_check($sformatf("point: cannot read X, Y and Z from %s", script_path(name)));
      return;
    end
    check_point(addr, coord_t'(values[0]), coord_t'(values[1]), coord_t'(values[2]));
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

      "ring": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_dec(tokens[2], number[0]) && number[0] > 0;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          ring_lo = addr_t'(hex[0]);
          ring_hi = addr_t'(hex[0]) + (addr_t'(number[0]) << MSM_DESC_SHIFT) - 1;
        end
      end

      "mem": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_DATA_W, hex[1]) && aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.preload(addr_t'(hex[0]), hex[1]);
      end

      "load": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else load_file(addr_t'(hex[0]), tokens[2]);
      end

      "region": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[1]) && aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.add_region(addr_t'(hex[0]), addr_t'(hex[1]));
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

      "poll": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]) && parse_hex(tokens[3], APB_DATA_W, hex[2]) &&
            parse_dec(tokens[4], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apb_poll(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]), APB_DATA_W'(hex[2]), number[0]);
      end

      "show": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          apb_read(APB_ADDR_W'(hex[0]), value);
          $display("show %s %0d", tokens[2], value);
        end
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

      "counter", "countermin": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], 64, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_counter(APB_ADDR_W'(hex[0]), 64'(hex[1]), command == "countermin");
      end

      "rate": begin
        ok = tokens.size() == 4 && parse_hex(tokens[2], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[3], APB_ADDR_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else report_rate(tokens[1], APB_ADDR_W'(hex[0]), APB_ADDR_W'(hex[1]));
      end

      "stallcheck": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_stalls(number[0]);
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

      "point": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            aligned(addr_t'(hex[0]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_point_file(addr_t'(hex[0]), tokens[2]);
      end

      // the result is compared only when the job's status word holds the given value
      "pointif": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]) && parse_hex(tokens[3], AXI_ADDR_W, hex[2]) &&
            aligned(addr_t'(hex[0])) && aligned(addr_t'(hex[2]));
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          beat_t desc = u_mem.peek(addr_t'(hex[0]));
          if (desc[STATUS_LSB+:32] === 32'(hex[1])) check_point_file(addr_t'(hex[2]), tokens[4]);
          else $display("tb: line %0d: status %h, result not compared", line_number,
                        desc[STATUS_LSB+:32]);
        end
      end

      "guard": begin
        ok = tokens.size() == 4 && (tokens[1] == "r" || tokens[1] == "w") &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[0]) && parse_hex(tokens[3], AXI_ADDR_W, hex[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          guard_write.push_back(tokens[1] == "w");
          guard_lo.push_back(addr_t'(hex[0]));
          guard_hi.push_back(addr_t'(hex[1]));
        end
      end

      "unguard": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          guard_write.delete();
          guard_lo.delete();
          guard_hi.delete();
        end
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

      "errclear": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.clear_errors();
      end

      "errlog": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else u_mem.clear_error_events();
      end

      "errfirst": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            aligned(addr_t'(hex[0])) && parse_dec(tokens[2], number[0]) && number[0] < 65536;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_first_error(addr_t'(hex[0]), 16'(number[0]));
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

      "reset": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]) && number[0] > 0;
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else apply_reset(int'(number[0]));
      end

      "resetwrite": begin
        ok = tokens.size() == 4 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], APB_DATA_W, hex[1]) && parse_dec(tokens[3], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else reset_with_write(APB_ADDR_W'(hex[0]), APB_DATA_W'(hex[1]), int'(number[0]));
      end

      "statwait": begin
        ok = tokens.size() == 3 && parse_dec(tokens[1], number[0]) &&
            parse_dec(tokens[2], number[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else wait_status(int'(number[0]), number[1]);
      end

      "arclear": begin
        if (tokens.size() != 1) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          read_log_addr.delete();
          read_log_len.delete();
          read_log_cycle.delete();
          reads_peak = reads_open;
          ids_peak = 0;
        end
      end

      "arcount": begin
        ok = tokens.size() == 5 && parse_hex(tokens[1], AXI_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], AXI_ADDR_W, hex[1]) && parse_dec(tokens[3], number[0]) &&
            parse_dec(tokens[4], number[1]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_read_count(addr_t'(hex[0]), addr_t'(hex[1]), number[0], number[1]);
      end

      "readpeak": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else check_read_peak(number[0]);
      end

      // whether a counter moves over a gap of cycles, to tell the phase of a job at the ports
      "moving": begin
        logic [APB_DATA_W-1:0] first;
        ok = tokens.size() == 4 && parse_hex(tokens[1], APB_ADDR_W, hex[0]) &&
            parse_hex(tokens[2], 1, hex[1]) && parse_dec(tokens[3], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else begin
          apb_read(APB_ADDR_W'(hex[0]), first);
          repeat (int'(number[0])) @(posedge clk);
          apb_read(APB_ADDR_W'(hex[0]), value);
          $display("show moving %h %0d then %0d at cycle %0d", hex[0][APB_ADDR_W-1:0], first, value,
                   cycle);
          if ((value != first) == hex[1][0]) pass_check();
          else
            fail_check($sformatf("moving %h expected %s seen %0d then %0d", hex[0][APB_ADDR_W-1:0],
                                 hex[1][0] ? "a change" : "no change", first, value));
        end
      end

      "statcount": begin
        ok = tokens.size() == 2 && parse_dec(tokens[1], number[0]);
        if (!ok) fail_check({"bad line: ", tokens_text(tokens)});
        else if (u_mem.status_count == int'(number[0])) pass_check();
        else
          fail_check($sformatf("statcount expected %0d status writes seen %0d", number[0],
                               u_mem.status_count));
      end

      "jobcycles": begin
        if (tokens.size() != 2) fail_check({"bad line: ", tokens_text(tokens)});
        else report_job_cycles(tokens[1]);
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
    if (!$value$plusargs("script=%s", path)) begin
      $display("tb: no +script=<path> given");
      report();
      $fatal(1, "no script");
    end
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "/") begin
        script_dir = path.substr(0, i);
        break;
      end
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
    if (!done) fail_check("script ended without end");
    finish_run();
  end

endmodule
