module bnt_dma_tb;
  import bnt_pkg::*;

  parameter int unsigned LOG_ONCHIP = 8;
  parameter int unsigned FIELD_W = 256;
  parameter logic [255:0] MODULUS = BLS_P;
  parameter int unsigned LOADS = 80;
  parameter int unsigned STORES = 40;
  parameter int unsigned FETCHES = 40;
  parameter int unsigned STATUS_WRITES = 40;
  parameter int unsigned GROUP_LOADS = 120;
  parameter int unsigned GROUP_STORES = 80;

  localparam int unsigned ELEMENTS = 1 << LOG_ONCHIP;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned FAST_LATENCY = 150;
  localparam int unsigned FAST_SLACK = 40;
  // bursts that may still be accepted after the edge that delivers the error response
  localparam int unsigned READ_STOP_BURSTS = 3;
  localparam int unsigned WRITE_STOP_BURSTS = 3;
  localparam logic [255:0] FIELD_MASK = field_mask(FIELD_W);
  localparam int unsigned TILE_PERCENT = 40;
  // a data tag is reused at most this many cycles after the last beat of its burst
  localparam int unsigned TAG_TURNAROUND = 4;
  localparam int unsigned DATA_TAGS = 31;
  localparam int unsigned RATE_TILE_LOADS = 8;
  // back-to-back stores: requests, the open-store limit and the 32-beat groups of the rate run
  localparam int unsigned STREAM_STORES = 60;
  localparam int unsigned OPEN_STORES = 3;
  localparam int unsigned RATE_GROUPS = 24;
  localparam int unsigned RATE_B_LATENCY = 150;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
    longint unsigned       ready;
    logic                  failed;
  } read_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
  } write_addr_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned       ready;
    logic [1:0]            resp;
  } write_resp_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] lo;
    logic [AXI_ADDR_W-1:0] hi;
    logic [1:0]            resp;
  } window_t;

  typedef struct {
    logic [JOB_ID_W-1:0]   slot;
    int unsigned           target;
    logic [AXI_ADDR_W-1:0] base;
    int unsigned           log_n;
    logic                  bitrev;
    logic                  tile;
    int unsigned           log_rows;
    int unsigned           log_pitch;
    int unsigned           tile_shrink;
    int unsigned           spad_base;
    int unsigned           index_base;
    longint unsigned       span;
    status_code_e          code;
    int unsigned           index;
    logic [1:0]            resp;
  } transfer_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned errors;

  // dut ports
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
  logic dfetch_valid;
  logic [AXI_ADDR_W-1:0] dfetch_addr;
  logic dfetch_ready;
  logic desc_valid;
  logic [AXI_DATA_W-1:0] desc_data;
  logic desc_last;
  logic [1:0] desc_resp;
  logic ld_valid;
  dma_req_t ld;
  logic ld_ready;
  logic ld_done_valid;
  dma_done_t ld_done;
  logic sp_wr_valid;
  logic sp_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] sp_wr_addr;
  logic [1:0][FIELD_W-1:0] sp_wr_data;
  logic tw_wr_valid;
  logic tw_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] tw_wr_addr;
  logic [1:0][FIELD_W-1:0] tw_wr_data;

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
  logic st_valid;
  dma_req_t st;
  logic st_ready;
  logic st_read_done;
  logic st_done_valid;
  dma_done_t st_done;
  // each transfer is taken as a job of its own, so its first error response is granted
  logic rd_err_valid;
  logic [JOB_ID_W-1:0] rd_err_slot;
  logic wr_err_valid;
  logic [JOB_ID_W-1:0] wr_err_slot;
  logic sp_rd_valid;
  logic sp_rd_buf;
  logic [1:0][LOG_ONCHIP-1:0] sp_rd_addr;
  logic [1:0][FIELD_W-1:0] sp_rd_data;
  logic swr_valid;
  logic [AXI_ADDR_W-1:0] swr_addr;
  logic [95:0] swr_data;
  logic swr_ready;
  logic swr_done_valid;
  logic [1:0] swr_done_resp;

  // memory and bus model state
  logic [AXI_DATA_W-1:0] mem[logic [AXI_ADDR_W-1:0]];
  read_burst_t read_bursts[$];
  write_addr_t write_addrs[$];
  write_beat_t write_beats[$];
  int unsigned write_bursts_complete;
  write_resp_t write_resps[$];
  window_t read_windows[$];
  window_t write_windows[$];
  logic [AXI_ADDR_W-1:0] read_error_log[$];
  longint unsigned read_error_cycle[$];
  logic [AXI_ADDR_W-1:0] write_error_log[$];
  longint unsigned write_error_cycle[$];
  logic [AXI_ADDR_W-1:0] ar_log_addr[$];
  int unsigned ar_log_len[$];
  longint unsigned ar_log_cycle[$];
  logic [AXI_ADDR_W-1:0] aw_log_addr[$];
  int unsigned aw_log_len[$];
  longint unsigned aw_log_cycle[$];
  bit request_gaps;
  bit tag_watch;
  int unsigned tag_watch_ars;
  longint unsigned tag_idle;
  longint unsigned tag_idle_at_full;
  longint unsigned tag_idle_at_last;
  logic [31:0] rid_busy;
  int unsigned ar_ready_percent;
  int unsigned r_idle_percent;
  int unsigned r_latency_min;
  int unsigned r_latency_max;
  int unsigned aw_ready_percent;
  int unsigned w_ready_percent;
  int unsigned b_latency_min;
  int unsigned b_latency_max;
  int unsigned max_read_outstanding;
  int unsigned load_error_percent;
  int unsigned store_error_percent;
  int unsigned straddle_percent;
  bit errors_high;
  int unsigned group_percent;
  int unsigned load_errors_high;
  int unsigned store_errors_high;

  // back-to-back stores, checked in order as their done events come
  transfer_t stream_pending[$];
  int unsigned stream_buffer[$];
  bit stream_on;
  int unsigned stream_accepted;
  int unsigned stream_done;
  int unsigned stream_reads;
  int unsigned stream_reads_seen;
  int unsigned stream_open_max;
  int unsigned stream_checked;
  int unsigned stream_errors;
  int unsigned stream_errors_overlapped;
  logic [AXI_DATA_W-1:0] guard_mem[logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0] b_shown_addr;
  logic [AXI_ADDR_W-1:0] b_log_addr[$];

  // scratchpad and twiddle buffers
  logic [FIELD_W-1:0] load_mem[TARGETS][ELEMENTS];
  int unsigned load_count[TARGETS][ELEMENTS];
  logic [FIELD_W-1:0] store_mem[2][ELEMENTS];
  logic [1:0][FIELD_W-1:0] spad_stage1;
  logic [1:0][FIELD_W-1:0] spad_stage2;

  // scoreboard
  transfer_t loads_pending[$];
  bit target_busy[TARGETS];
  logic [AXI_ADDR_W-1:0] next_region;
  int unsigned loads_done;
  int unsigned stores_done;
  int unsigned loads_checked_data;
  int unsigned loads_non_canonical;
  int unsigned load_errors;
  int unsigned store_errors;
  int unsigned status_errors;
  int unsigned fetch_errors;
  int unsigned read_done_pulses;
  int unsigned tile_loads;
  int unsigned tile_loads_checked;
  int unsigned tile_loads_non_canonical;
  int unsigned tile_load_errors;
  int unsigned tile_stores;
  int unsigned tile_store_errors;
  int unsigned tile_bursts_checked;
  int unsigned group_loads_checked;
  int unsigned group_loads_non_canonical;
  int unsigned group_load_errors;
  int unsigned group_stores_checked;
  int unsigned group_store_errors;
  // requests per direction, tile_shrink and bitrev
  int unsigned group_kinds[2][3][2];

  bnt_dma_rd #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_rd (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_dfetch_valid (dfetch_valid),
      .i_dfetch_addr  (dfetch_addr),
      .o_dfetch_ready (dfetch_ready),
      .o_desc_valid   (desc_valid),
      .o_desc_data    (desc_data),
      .o_desc_last    (desc_last),
      .o_desc_resp    (desc_resp),
      .i_ld_valid     (ld_valid),
      .i_ld           (ld),
      .o_ld_ready     (ld_ready),
      .o_ld_done_valid(ld_done_valid),
      .o_ld_done      (ld_done),
      .o_err_valid    (rd_err_valid),
      .o_err_slot     (rd_err_slot),
      .i_err_first    (rd_err_valid),
      .o_sp_wr_valid  (sp_wr_valid),
      .o_sp_wr_buf    (sp_wr_buf),
      .o_sp_wr_addr   (sp_wr_addr),
      .o_sp_wr_data   (sp_wr_data),
      .o_tw_wr_valid  (tw_wr_valid),
      .o_tw_wr_buf    (tw_wr_buf),
      .o_tw_wr_addr   (tw_wr_addr),
      .o_tw_wr_data   (tw_wr_data)
  );

  bnt_dma_wr #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_wr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_st_valid      (st_valid),
      .i_st            (st),
      .o_st_ready      (st_ready),
      .o_st_read_done  (st_read_done),
      .o_st_done_valid (st_done_valid),
      .o_st_done       (st_done),
      .o_err_valid     (wr_err_valid),
      .o_err_slot      (wr_err_slot),
      .i_err_first     (wr_err_valid),
      .o_sp_rd_valid   (sp_rd_valid),
      .o_sp_rd_buf     (sp_rd_buf),
      .o_sp_rd_addr    (sp_rd_addr),
      .i_sp_rd_data    (sp_rd_data),
      .i_swr_valid     (swr_valid),
      .i_swr_addr      (swr_addr),
      .i_swr_data      (swr_data),
      .o_swr_ready     (swr_ready),
      .o_swr_done_valid(swr_done_valid),
      .o_swr_done_resp (swr_done_resp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // helpers
  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] mem_line(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] key;
    key = addr >> 6;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic logic [255:0] mem_slot(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] line;
    line = mem_line(addr);
    return line[addr[5]*256+:256];
  endfunction

  function automatic void set_slot(input logic [AXI_ADDR_W-1:0] addr, input logic [255:0] value);
    logic [AXI_DATA_W-1:0] line;
    line = mem_line(addr);
    line[addr[5]*256+:256] = value;
    mem[addr>>6] = line;
  endfunction

  function automatic logic [255:0] random_wide();
    logic [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_line();
    return {random_wide(), random_wide()};
  endfunction

  function automatic logic [255:0] random_canonical();
    return (random_wide() & FIELD_MASK) % MODULUS;
  endfunction

  function automatic int unsigned reverse_bits(input int unsigned value, input int unsigned bits);
    int unsigned reversed;
    reversed = 0;
    for (int i = 0; i < bits; i++) if (value[i]) reversed[bits-1-i] = 1'b1;
    return reversed;
  endfunction

  function automatic logic [1:0] window_resp(
      input window_t windows[$], input logic [AXI_ADDR_W-1:0] addr, input int unsigned beats);
    logic [AXI_ADDR_W-1:0] last;
    last = addr + 64 * beats - 1;
    foreach (windows[k]) begin
      if (addr <= windows[k].hi && last >= windows[k].lo) return windows[k].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // half of the faults sit in the first eighth of a vector, so that later bursts are still due
  function automatic int unsigned error_start(input int unsigned n);
    return chance(50) ? $urandom_range((n - 1) / 8) : $urandom_range(n - 1);
  endfunction

  function automatic logic [1:0] random_err();
    return chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  // a region starts at a random beat of a page, so bursts meet 4 KiB boundaries at every offset
  function automatic logic [AXI_ADDR_W-1:0] allocate(input longint unsigned bytes);
    logic [AXI_ADDR_W-1:0] base;
    base = next_region + 64 * $urandom_range(63);
    next_region = ((base + bytes + 4095) & ~64'hfff) + 4096 * $urandom_range(3);
    return base;
  endfunction

  function automatic int unsigned random_log_n();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick == 0) return 1;
    if (pick == 1) return 2;
    if (pick == 2) return LOG_ONCHIP;
    return $urandom_range(LOG_ONCHIP, 1);
  endfunction

  function automatic int unsigned random_pitch();
    int unsigned pick;
    pick = $urandom_range(3);
    case (pick)
      0: return $urandom_range(6, 3);
      1: return 7;
      2: return $urandom_range(12, 8);
      default: return $urandom_range(MAX_LOG_N_LIMIT - (LOG_ONCHIP - 3), 13);
    endcase
  endfunction

  // a region that crosses a 4 GiB boundary, so the upper address half steps inside a request
  function automatic logic [AXI_ADDR_W-1:0] allocate_straddle(input longint unsigned bytes,
                                                              input bit tile);
    logic [AXI_ADDR_W-1:0] boundary;
    logic [AXI_ADDR_W-1:0] base;
    boundary = ((next_region >> 32) + 1) << 32;
    base = boundary - 64 * (1 + $urandom_range((bytes - 1) / 64));
    if (tile) base = base & ~64'hff;
    next_region = ((base + bytes + 4095) & ~64'hfff) + 4096 * $urandom_range(3);
    return base;
  endfunction

  // element k of a request in bus order: its offset in elements from the request address and
  // its scratchpad address. Column j of tile row r is element r * 2^(3 - tile_shrink) + j.
  function automatic int unsigned row_elements(input transfer_t req);
    return 8 >> req.tile_shrink;
  endfunction

  function automatic int unsigned req_offset(input transfer_t req, input int unsigned k);
    if (!req.tile) return k;
    return (k / row_elements(req)) * (1 << req.log_pitch) + k % row_elements(req);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] req_addr(input transfer_t req, input int unsigned k);
    return req.base + 32 * longint'(req_offset(req, k));
  endfunction

  function automatic int unsigned req_spad(input transfer_t req, input int unsigned k);
    int unsigned row;
    int unsigned column;
    row = k / row_elements(req);
    column = k % row_elements(req);
    if (req.tile && req.bitrev) begin
      row = reverse_bits(row, req.log_rows);
      column = reverse_bits(column, req.log_rows);
      return req.spad_base + row * (1 << req.log_rows) + column;
    end
    if (req.tile) return req.spad_base + column * (1 << req.log_rows) + row;
    return req.spad_base + (req.bitrev ? reverse_bits(k, req.log_n) : k);
  endfunction

  // first element above the 4 GiB boundary inside a request, if any
  function automatic int unsigned first_high(input transfer_t req);
    for (int k = 0; k < (1 << req.log_n); k++) begin
      if (req_addr(req, k) >> 32 != req.base >> 32) return k;
    end
    return 1 << req.log_n;
  endfunction

  // bus errors start above the 4 GiB boundary of a request when errors_high is set
  function automatic int unsigned fault_start(input transfer_t req, input bit write);
    int unsigned high;
    high = first_high(req);
    if (!errors_high || high == 1 << req.log_n) return error_start(1 << req.log_n);
    if (write) store_errors_high++;
    else load_errors_high++;
    return high;
  endfunction

  task automatic error(input string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endtask

  // read side of the memory
  always @(posedge clk) begin
    if (!rst_n) begin
      read_bursts.delete();
      rid_busy = '0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        read_burst_t b;
        if (arsize != 3'd6 || arburst != AXI_BURST_INCR) error("read burst type");
        if (araddr[5:0] != 0 || arlen > 15) error("read burst shape");
        if ((araddr & 64'hfff) + 64 * (arlen + 1) > 4096) error("read burst crosses 4 KiB");
        if (rid_busy[arid]) error($sformatf("ARID %0d reused while outstanding", arid));
        if (arid == DESC_TAG && arlen != 1) error("descriptor fetch is not two beats");
        b.id    = arid;
        b.addr  = araddr;
        b.len   = arlen + 1;
        b.beat  = 0;
        b.ready = cycle + $urandom_range(r_latency_max, r_latency_min);
        b.failed = 1'b0;
        ar_log_addr.push_back(araddr);
        ar_log_len.push_back(arlen + 1);
        ar_log_cycle.push_back(cycle);
        read_bursts.push_back(b);
        rid_busy[arid] = 1'b1;
        if (read_bursts.size() > max_read_outstanding) max_read_outstanding = read_bursts.size();
        if (read_bursts.size() > 32) error("more than 32 read bursts outstanding");
      end
      arready <= chance(ar_ready_percent);

      if (!rvalid || rready) begin
        int unsigned eligible[$];
        eligible.delete();
        rvalid <= 1'b0;
        if (rvalid) begin
          foreach (read_bursts[k]) begin
            if (read_bursts[k].id == rid) begin
              read_bursts[k].beat++;
              if (read_bursts[k].beat == read_bursts[k].len) begin
                rid_busy[rid] = 1'b0;
                read_bursts.delete(k);
              end
              break;
            end
          end
        end
        foreach (read_bursts[k]) begin
          if (read_bursts[k].ready <= cycle) eligible.push_back(k);
        end
        if (eligible.size() != 0 && !chance(r_idle_percent)) begin
          int unsigned k;
          logic [1:0] resp;
          k = eligible[$urandom_range(eligible.size()-1)];
          rvalid <= 1'b1;
          rid    <= read_bursts[k].id;
          rdata  <= mem_line(read_bursts[k].addr + 64 * read_bursts[k].beat);
          rlast  <= (read_bursts[k].beat == read_bursts[k].len - 1);
          resp = window_resp(read_windows, read_bursts[k].addr + 64 * read_bursts[k].beat, 1);
          rresp <= resp;
          if (resp != AXI_RESP_OKAY && !read_bursts[k].failed) begin
            read_bursts[k].failed = 1'b1;
            read_error_log.push_back(read_bursts[k].addr);
            read_error_cycle.push_back(cycle);
          end
        end
      end
    end
  end

  // write side of the memory
  always @(posedge clk) begin
    if (!rst_n) begin
      write_addrs.delete();
      write_beats.delete();
      write_resps.delete();
      b_log_addr.delete();
      write_bursts_complete = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      if (awvalid && awready) begin
        write_addr_t a;
        if (awsize != 3'd6 || awburst != AXI_BURST_INCR) error("write burst type");
        if (awaddr[5:0] != 0 || awlen > 15) error("write burst shape");
        if ((awaddr & 64'hfff) + 64 * (awlen + 1) > 4096) error("write burst crosses 4 KiB");
        a.id   = awid;
        a.addr = awaddr;
        a.len  = awlen + 1;
        write_addrs.push_back(a);
        aw_log_addr.push_back(awaddr);
        aw_log_len.push_back(awlen + 1);
        aw_log_cycle.push_back(cycle);
      end
      if (wvalid && wready) begin
        write_beat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        write_beats.push_back(w);
        if (wlast) write_bursts_complete++;
      end
      while (write_addrs.size() != 0 && write_bursts_complete != 0) begin
        write_addr_t a;
        write_resp_t r;
        int unsigned beats;
        a = write_addrs.pop_front();
        beats = 0;
        forever begin
          write_beat_t w;
          logic [AXI_DATA_W-1:0] line;
          w = write_beats.pop_front();
          if (a.id == 1) begin
            if (w.strb != 64'hfff0 || a.len != 1 || a.addr[5:0] != 0) error("status write shape");
          end else if (w.strb != '1) begin
            error("data write strobes");
          end
          line = mem_line(a.addr + 64 * beats);
          for (int b = 0; b < AXI_STRB_W; b++) if (w.strb[b]) line[b*8+:8] = w.data[b*8+:8];
          mem[(a.addr+64*beats)>>6] = line;
          beats++;
          if (w.last) break;
        end
        write_bursts_complete--;
        if (beats != a.len)
          error($sformatf("write burst of %0d beats for AWLEN %0d", beats, a.len - 1));
        r.id = a.id;
        r.addr = a.addr;
        r.ready = cycle + $urandom_range(b_latency_max, b_latency_min);
        r.resp = window_resp(write_windows, a.addr, a.len);
        write_resps.push_back(r);
      end
      awready <= chance(aw_ready_percent);
      wready  <= chance(w_ready_percent);

      if (!bvalid || bready) begin
        int unsigned eligible[$];
        eligible.delete();
        if (bvalid) b_log_addr.push_back(b_shown_addr);
        bvalid <= 1'b0;
        foreach (write_resps[k]) begin
          bit first;
          first = 1'b1;
          for (int j = 0; j < k; j++) if (write_resps[j].id == write_resps[k].id) first = 1'b0;
          if (first && write_resps[k].ready <= cycle) eligible.push_back(k);
        end
        if (eligible.size() != 0 && chance(80)) begin
          int unsigned k;
          k = eligible[$urandom_range(eligible.size()-1)];
          bvalid <= 1'b1;
          bid    <= write_resps[k].id;
          b_shown_addr <= write_resps[k].addr;
          bresp  <= write_resps[k].resp;
          if (write_resps[k].resp != AXI_RESP_OKAY) begin
            write_error_log.push_back(write_resps[k].addr);
            write_error_cycle.push_back(cycle);
          end
          write_resps.delete(k);
        end
      end
    end
  end

  // scratchpad and twiddle buffers
  always @(posedge clk) begin
    if (rst_n) begin
      if (sp_wr_valid && tw_wr_valid) error("scratchpad and twiddle write in one cycle");
      if (sp_wr_valid || tw_wr_valid) begin
        int unsigned t;
        t = sp_wr_valid ? int'(sp_wr_buf) : 2 + int'(tw_wr_buf);
        for (int e = 0; e < 2; e++) begin
          logic [LOG_ONCHIP-1:0] a;
          a = sp_wr_valid ? sp_wr_addr[e] : tw_wr_addr[e];
          load_mem[t][a] = sp_wr_valid ? sp_wr_data[e] : tw_wr_data[e];
          load_count[t][a]++;
        end
      end
      spad_stage1 <= '0;
      if (sp_rd_valid) begin
        for (int e = 0; e < 2; e++) spad_stage1[e] <= store_mem[sp_rd_buf][sp_rd_addr[e]];
      end
      spad_stage2 <= spad_stage1;
      if (st_read_done) read_done_pulses++;
    end
  end

  assign sp_rd_data = spad_stage2;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      $error("watchdog: no progress for %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // data tags in use, sampled between edges
  always @(negedge clk) begin
    if (rst_n && tag_watch) begin
      int unsigned busy;
      busy = $countones(rid_busy[DATA_TAGS-1:0]) + int'(arvalid && arid != DESC_TAG);
      tag_idle += DATA_TAGS - busy;
      if (arvalid && arready && arid != DESC_TAG) begin
        tag_watch_ars++;
        if (tag_watch_ars == DATA_TAGS) tag_idle_at_full = tag_idle;
        tag_idle_at_last = tag_idle;
      end
    end
  end

  // load checker
  always @(posedge clk) begin
    if (rst_n && ld_done_valid) begin
      transfer_t req;
      last_progress = cycle;
      if (loads_pending.size() == 0) begin
        error("load done without a request");
      end else begin
        req = loads_pending.pop_front();
        check_load(req);
        target_busy[req.target] = 1'b0;
        loads_done++;
      end
    end
  end

  // bursts of a request in issue order: one burst per tile row, and linear bursts
  // that follow each other without a gap. A request cut short by an error may stop early.
  task automatic check_bursts(input transfer_t req, input bit write, input bit complete);
    logic [AXI_ADDR_W-1:0] expected;
    int unsigned bursts;
    int unsigned rows;
    expected = req.base;
    bursts = 0;
    rows = 1 << req.log_rows;
    for (int k = 0; k < (write ? aw_log_addr.size() : ar_log_addr.size()); k++) begin
      logic [AXI_ADDR_W-1:0] addr;
      int unsigned len;
      int unsigned row_beats;
      addr = write ? aw_log_addr[k] : ar_log_addr[k];
      len  = write ? aw_log_len[k] : ar_log_len[k];
      if (addr < req.base || addr >= req.base + req.span) continue;
      if (req.tile) begin
        expected  = req.base + 32 * (longint'(bursts) << req.log_pitch);
        row_beats = row_elements(req) / 2;
        if (bursts >= rows || addr != expected || len != row_beats) begin
          error($sformatf(
                "%s burst %0d of the tile at %h: %h, %0d beats, expected %h, %0d beats",
                write ? "write" : "read",
                bursts,
                req.base,
                addr,
                len,
                expected,
                row_beats
                ));
          return;
        end
      end else begin
        if (addr != expected) begin
          error($sformatf("%s burst at %h, expected %h", write ? "write" : "read", addr, expected));
          return;
        end
        expected = addr + 64 * len;
      end
      bursts++;
    end
    if (complete && req.tile && bursts != rows) begin
      error($sformatf("%0d bursts for a tile of %0d rows", bursts, rows));
    end
    if (complete && !req.tile && expected != req.base + req.span) begin
      error($sformatf("linear bursts end at %h, expected %h", expected, req.base + req.span));
    end
    if (req.tile) tile_bursts_checked += bursts;
  endtask

  task automatic check_load(input transfer_t req);
    int unsigned n;
    logic [AXI_ADDR_W-1:0] expected_addr;
    logic [AXI_ADDR_W-1:0] end_addr;
    longint unsigned error_cycle;
    int unsigned late;
    n = 1 << req.log_n;
    end_addr = req.base + req.span;
    if (ld_done.slot != req.slot) error("load done slot");
    if (ld_done.status.code != req.code) begin
      error($sformatf("load at %h: code %0d, expected %0d", req.base, ld_done.status.code, req.code
            ));
      return;
    end
    if (ld_done.status.axi_write) error("load reports a write error");
    if (ld_done.first_error != (req.code == ST_AXI_ERROR)) error("load first error mark");
    check_bursts(req, 1'b0, req.code != ST_AXI_ERROR);
    if (req.code == ST_AXI_ERROR) begin
      load_errors++;
      if (req.tile) tile_load_errors++;
      if (is_group(req)) group_load_errors++;
      expected_addr = '1;
      error_cycle   = 0;
      foreach (read_error_log[k]) begin
        if (read_error_log[k] >= req.base && read_error_log[k] < end_addr) begin
          expected_addr = read_error_log[k];
          error_cycle   = read_error_cycle[k];
          break;
        end
      end
      late = 0;
      foreach (ar_log_addr[k]) begin
        if (ar_log_addr[k] >= req.base && ar_log_addr[k] < end_addr &&
            ar_log_cycle[k] > error_cycle + 1)
          late++;
      end
      if (late > READ_STOP_BURSTS) error($sformatf("%0d read bursts after the error", late));
      if (ld_done.status.err_addr != expected_addr) begin
        error($sformatf("load error address %h, expected %h", ld_done.status.err_addr, expected_addr
              ));
      end
      if (ld_done.status.axi_resp != req.resp) error("load error response");
      if (ld_done.status.index != 0) error("load error carries an index");
      return;
    end
    if (ld_done.status.axi_resp != 0 || ld_done.status.err_addr != 0) error("load error fields");
    if (req.code == ST_NON_CANONICAL) begin
      loads_non_canonical++;
      if (req.tile) tile_loads_non_canonical++;
      if (is_group(req)) group_loads_non_canonical++;
    end
    if (ld_done.status.index != req.index) begin
      error($sformatf("load index %0d, expected %0d", ld_done.status.index, req.index));
    end
    for (int a = 0; a < ELEMENTS; a++) begin
      if ((a < req.spad_base || a >= req.spad_base + n) && load_count[req.target][a] != 0)
        error($sformatf("write outside the vector at %0d", a));
    end
    for (int k = 0; k < n; k++) begin
      int unsigned a;
      logic [255:0] value;
      a = req_spad(req, k);
      value = mem_slot(req_addr(req, k));
      if (load_count[req.target][a] != 1) begin
        error($sformatf("element %0d written %0d times", k, load_count[req.target][a]));
      end else if (load_mem[req.target][a] != value[FIELD_W-1:0]) begin
        error($sformatf(
              "element %0d at address %0d: %h, expected %h",
              k,
              a,
              load_mem[req.target][a],
              value[FIELD_W-1:0]
              ));
      end
    end
    loads_checked_data++;
    if (req.tile) tile_loads_checked++;
    if (is_group(req)) group_loads_checked++;
  endtask

  // request layout, drawn at random

  // a tile request other than a full column batch
  function automatic bit is_group(input transfer_t req);
    return req.tile && (req.tile_shrink != 0 || req.spad_base != 0 || req.bitrev ||
                        req.log_rows != LOG_ONCHIP - 3);
  endfunction

  // Rows of 2^(3 - tile_shrink) elements, at any spad_base of the request's alignment. A bitrev
  // group is square, otherwise the row count is free up to the buffer size.
  function automatic void plan_group(inout transfer_t req);
    req.tile_shrink = $urandom_range(2);
    req.bitrev = chance(50);
    req.log_rows = req.bitrev ? 3 - req.tile_shrink :
        $urandom_range(LOG_ONCHIP - 3 + req.tile_shrink);
    req.log_n = req.log_rows + 3 - req.tile_shrink;
    req.spad_base = $urandom_range((1 << (LOG_ONCHIP - req.log_n)) - 1) << req.log_n;
    req.log_pitch = $urandom_range(3, 0) == 0 ? 3 - req.tile_shrink + $urandom_range(2) :
        random_pitch();
    if (req.log_pitch < 3 - req.tile_shrink) req.log_pitch = 3 - req.tile_shrink;
    if (req.log_rows + req.log_pitch > MAX_LOG_N_LIMIT)
      req.log_pitch = MAX_LOG_N_LIMIT - req.log_rows;
  endfunction

  function automatic void plan_request(inout transfer_t req, input bit tile, input bit full_size);
    int unsigned max_offset;
    req.tile = tile;
    req.log_n = (tile || full_size) ? LOG_ONCHIP : random_log_n();
    req.log_rows = tile ? LOG_ONCHIP - 3 : 0;
    req.log_pitch = tile ? random_pitch() : 0;
    req.bitrev = 1'b0;
    req.tile_shrink = 0;
    req.spad_base = 0;
    if (tile && chance(group_percent)) plan_group(req);
    if (tile) begin
      req.span = longint'((1 << req.log_rows) - 1) << req.log_pitch;
      req.span = 32 * (req.span + row_elements(req));
    end else begin
      req.span = 32 * (longint'(1) << req.log_n);
    end
    max_offset = req_offset(req, (1 << req.log_n) - 1);
    req.index_base = chance(50) ? 0 : $urandom_range((1 << INDEX_W) - 1 - max_offset);
    if (chance(straddle_percent)) req.base = allocate_straddle(req.span, tile);
    else if (tile) req.base = (allocate(req.span + 192) + 255) & ~64'hff;
    else req.base = allocate(req.span);
  endfunction

  // load driver
  task automatic run_loads(input int unsigned count, input bit allow_faults, input bit full_size,
                           input int unsigned tile_percent);
    for (int k = 0; k < count; k++) begin
      transfer_t   req;
      int unsigned n;
      int unsigned target;
      int unsigned free_targets[$];
      do begin
        @(posedge clk);
        free_targets.delete();
        for (int t = 0; t < TARGETS; t++) if (!target_busy[t]) free_targets.push_back(t);
      end while (free_targets.size() == 0);
      target = free_targets[$urandom_range(free_targets.size()-1)];
      req.slot = 2'($urandom());
      req.target = target;
      plan_request(req, chance(tile_percent), full_size);
      if (!req.tile) req.bitrev = chance(50);
      n = 1 << req.log_n;
      req.code = ST_DONE;
      req.index = 0;
      req.resp = AXI_RESP_OKAY;
      for (int i = 0; i < n; i++) set_slot(req_addr(req, i), random_canonical());
      if (allow_faults && chance(30)) begin
        int unsigned offenders;
        int unsigned lowest;
        offenders = $urandom_range(3, 1);
        for (int j = 0; j < offenders; j++) begin
          int unsigned i;
          int unsigned kind;
          logic [255:0] value;
          i = $urandom_range(n - 1);
          kind = $urandom_range(4);
          case (kind)
            0: value = MODULUS;
            1: value = MODULUS + $urandom_range(1000, 1);
            2: value = FIELD_MASK;
            3:
            value = (FIELD_W < 256) ?
                (random_canonical() | (256'd1 << $urandom_range(255, FIELD_W))) : ~256'd0;
            default: value = MODULUS - 1;
          endcase
          set_slot(req_addr(req, i), value);
        end
        lowest = '1;
        for (int i = 0; i < n; i++) begin
          if (mem_slot(req_addr(req, i)) >= MODULUS && req_offset(req, i) < lowest)
            lowest = req_offset(req, i);
        end
        if (lowest != '1) begin
          req.code  = ST_NON_CANONICAL;
          req.index = req.index_base + lowest;
        end
      end
      if (allow_faults && chance(load_error_percent)) begin
        window_t w;
        int unsigned first;
        int unsigned last;
        first = fault_start(req, 1'b0);
        last = first + $urandom_range(
            req.tile ? row_elements(req) - 1 - first % row_elements(req) : n - 1 - first);
        if (req.tile && chance(30)) last = $urandom_range(n - 1, first);
        w.lo   = req_addr(req, first);
        w.hi   = req_addr(req, last) + 31;
        w.resp = random_err();
        read_windows.push_back(w);
        if (chance(50)) set_slot(req.base, MODULUS);
        req.code  = ST_AXI_ERROR;
        req.index = 0;
        req.resp  = w.resp;
      end
      for (int a = 0; a < ELEMENTS; a++) load_count[target][a] = 0;
      target_busy[target] = 1'b1;
      loads_pending.push_back(req);
      if (req.tile) tile_loads++;
      if (is_group(req)) group_kinds[0][req.tile_shrink][req.bitrev]++;
      ld_valid <= 1'b1;
      ld <= '0;
      ld.slot <= req.slot;
      ld.addr <= req.base;
      ld.log_n <= LOG_N_W'(req.log_n);
      ld.buf_sel <= target[0];
      ld.to_twiddle <= target[1];
      ld.bitrev <= req.bitrev;
      ld.tile <= req.tile;
      ld.log_rows <= LOG_N_W'(req.log_rows);
      ld.log_pitch <= LOG_N_W'(req.log_pitch);
      ld.tile_shrink <= 2'(req.tile_shrink);
      ld.spad_base <= SPAD_BASE_W'(req.spad_base);
      ld.index_base <= INDEX_W'(req.index_base);
      do @(posedge clk); while (!ld_ready);
      ld_valid <= 1'b0;
      ld <= '0;
      repeat ((request_gaps && $urandom_range(3) == 0) ? $urandom_range(40) : 0) @(posedge clk);
    end
    while (loads_pending.size() != 0) @(posedge clk);
  endtask

  // store driver
  task automatic fill_store(input int unsigned buffer);
    for (int a = 0; a < ELEMENTS; a++) store_mem[buffer][a] = random_wide() & FIELD_MASK;
  endtask

  task automatic run_stores(input int unsigned count, input bit allow_faults, input bit full_size,
                            input bit check_rate, input int unsigned tile_percent);
    int unsigned buffer;
    buffer = 0;
    fill_store(buffer);
    for (int k = 0; k < count; k++) begin
      transfer_t req;
      int unsigned n;
      int unsigned pulses;
      logic [AXI_DATA_W-1:0] expected_mem[logic [AXI_ADDR_W-1:0]];
      logic [AXI_ADDR_W-1:0] first_line;
      logic [AXI_ADDR_W-1:0] end_line;
      bit fail;
      longint unsigned start;
      fail = allow_faults && chance(store_error_percent);
      req.slot = 2'($urandom());
      plan_request(req, chance(tile_percent), full_size || (fail && chance(50)));
      n = 1 << req.log_n;

      // the request's lines and the free lines of its first and last page hold random data
      first_line = req.base >> 6 & ~64'h3f;
      end_line = ((req.base + req.span + 4095) & ~64'hfff) >> 6;
      expected_mem.delete();
      for (int r = 0; r < (req.tile ? 1 << req.log_rows : 1); r++) begin
        logic [AXI_ADDR_W-1:0] row_line;
        row_line = req_addr(req, row_elements(req) * r) >> 6;
        for (longint line = row_line - 1; line <= row_line + (req.tile ? 4 : n / 2); line++) begin
          if (line >= first_line && line < end_line && !expected_mem.exists(line)) begin
            mem[line] = random_line();
            expected_mem[line] = mem[line];
          end
        end
      end
      for (int i = 0; i < n; i++) begin
        logic [AXI_ADDR_W-1:0] addr;
        addr = req_addr(req, i);
        expected_mem[addr>>6][addr[5]*256+:256] = 256'(store_mem[buffer][req_spad(req, i)]);
      end

      req.resp = AXI_RESP_OKAY;
      if (fail) begin
        window_t w;
        int unsigned first;
        first  = fault_start(req, 1'b1);
        w.lo   = req_addr(req, first);
        w.hi   = req_addr(req, $urandom_range(n - 1, first)) + 31;
        w.resp = random_err();
        write_windows.push_back(w);
        req.resp = w.resp;
      end
      pulses = read_done_pulses;
      st_valid <= 1'b1;
      st <= '0;
      st.slot <= req.slot;
      st.addr <= req.base;
      st.log_n <= LOG_N_W'(req.log_n);
      st.buf_sel <= buffer[0];
      st.tile <= req.tile;
      st.log_rows <= LOG_N_W'(req.log_rows);
      st.log_pitch <= LOG_N_W'(req.log_pitch);
      st.bitrev <= req.bitrev;
      st.tile_shrink <= 2'(req.tile_shrink);
      st.spad_base <= SPAD_BASE_W'(req.spad_base);
      st.index_base <= INDEX_W'(req.index_base);
      do @(posedge clk); while (!st_ready);
      start = cycle;
      st_valid <= 1'b0;
      st <= '0;
      fill_store(1 - buffer);
      do @(posedge clk); while (!st_done_valid);
      last_progress = cycle;
      if (read_done_pulses != pulses + 1) begin
        error($sformatf("%0d read-done pulses for one store", read_done_pulses - pulses));
      end
      if (st_done.slot != req.slot) error("store done slot");
      stores_done++;
      if (req.tile) tile_stores++;
      if (is_group(req)) group_kinds[1][req.tile_shrink][req.bitrev]++;
      check_bursts(req, 1'b1, !fail);
      if (fail) begin
        logic [AXI_ADDR_W-1:0] expected_addr;
        longint unsigned error_cycle;
        int unsigned late;
        store_errors++;
        if (req.tile) tile_store_errors++;
        if (is_group(req)) group_store_errors++;
        expected_addr = '1;
        error_cycle   = 0;
        foreach (write_error_log[j]) begin
          if (write_error_log[j] >= req.base && write_error_log[j] < req.base + req.span) begin
            expected_addr = write_error_log[j];
            error_cycle   = write_error_cycle[j];
            break;
          end
        end
        late = 0;
        foreach (aw_log_addr[j]) begin
          if (aw_log_addr[j] >= req.base && aw_log_addr[j] < req.base + req.span &&
              aw_log_cycle[j] > error_cycle + 1)
            late++;
        end
        if (late > WRITE_STOP_BURSTS) error($sformatf("%0d write bursts after the error", late));
        if (!st_done.first_error) error("store error without the first error mark");
        if (st_done.status.code != ST_AXI_ERROR || !st_done.status.axi_write ||
            st_done.status.axi_resp != req.resp || st_done.status.err_addr != expected_addr) begin
          error($sformatf(
                "store error status %p, expected address %h", st_done.status, expected_addr));
        end
      end else begin
        if (st_done.status != job_status_t'{code: ST_DONE, default: '0}) error("store status");
        if (st_done.first_error) error("store first error mark without an error");
        foreach (expected_mem[line]) begin
          if (mem_line(line << 6) != expected_mem[line]) begin
            error($sformatf("memory line %h after the store at %h", line << 6, req.base));
          end
        end
        if (is_group(req)) group_stores_checked++;
        if (check_rate) begin
          $display("%s store of %0d beats: %0d cycles", req.tile ? "tile" : "linear", n / 2,
                   cycle - start);
          if (cycle - start > n / 2 + b_latency_max + FAST_SLACK) begin
            error("store below one beat per cycle");
          end
        end
      end
      buffer = 1 - buffer;
      repeat ((request_gaps && $urandom_range(3) == 0) ? $urandom_range(20) : 0) @(posedge clk);
    end
  endtask

  // back-to-back stores

  // a square bitrev group of 32 beats, the store of the bit-reversal pass at LOG_ONCHIP 7 and up
  function automatic void plan_rate_group(inout transfer_t req);
    req.tile = 1'b1;
    req.tile_shrink = 0;
    req.bitrev = 1'b1;
    req.log_rows = 3;
    req.log_n = 6;
    req.spad_base = $urandom_range((1 << (LOG_ONCHIP - 6)) - 1) << 6;
    req.log_pitch = random_pitch();
    req.span = 32 * ((longint'(7) << req.log_pitch) + 8);
    req.index_base = 0;
    req.base = (allocate(req.span + 192) + 255) & ~64'hff;
  endfunction

  // lines next to the rows of a request, inside its first and last page
  function automatic void near_lines(input transfer_t req, ref logic [AXI_ADDR_W-1:0] lines[$]);
    logic [AXI_ADDR_W-1:0] first_line;
    logic [AXI_ADDR_W-1:0] end_line;
    first_line = req.base >> 6 & ~64'h3f;
    end_line   = ((req.base + req.span + 4095) & ~64'hfff) >> 6;
    lines.delete();
    for (int r = 0; r < (req.tile ? 1 << req.log_rows : 1); r++) begin
      logic [AXI_ADDR_W-1:0] row_line;
      row_line = req_addr(req, row_elements(req) * r) >> 6;
      for (
          longint line = row_line - 1;
          line <= row_line + (req.tile ? 4 : (1 << req.log_n) / 2);
          line++
      ) begin
        if (line >= first_line && line < end_line) lines.push_back(line);
      end
    end
  endfunction

  // The request's lines get random data, and the lines around them are kept to be compared
  // when the store is done.
  function automatic void prepare_stream_store(inout transfer_t req, input bit fail);
    logic [AXI_ADDR_W-1:0] lines[$];
    bit covered[logic [AXI_ADDR_W-1:0]];
    for (int i = 0; i < (1 << req.log_n); i++) covered[req_addr(req, i)>>6] = 1'b1;
    near_lines(req, lines);
    foreach (lines[k]) begin
      if (!covered.exists(lines[k]) && !guard_mem.exists(lines[k])) begin
        mem[lines[k]] = random_line();
        guard_mem[lines[k]] = mem[lines[k]];
      end
    end
    foreach (covered[line]) mem[line] = random_line();
    req.resp = AXI_RESP_OKAY;
    if (fail) begin
      window_t w;
      int unsigned first;
      first  = fault_start(req, 1'b1);
      w.lo   = req_addr(req, first);
      w.hi   = req_addr(req, $urandom_range((1 << req.log_n) - 1, first)) + 31;
      w.resp = random_err();
      write_windows.push_back(w);
      req.resp = w.resp;
    end
  endfunction

  task automatic check_stream_done();
    transfer_t req;
    int unsigned buffer;
    int unsigned bursts;
    int unsigned responses;
    logic [AXI_ADDR_W-1:0] lines[$];
    last_progress = cycle;
    if (stream_pending.size() == 0) begin
      error("store done without a request");
      return;
    end
    req = stream_pending.pop_front();
    buffer = stream_buffer.pop_front();
    stream_done++;
    if (st_done.slot != req.slot) begin
      error($sformatf("store done for slot %0d, expected slot %0d", st_done.slot, req.slot));
    end
    if (read_done_pulses - stream_reads < stream_done) error("store done before its read-done");

    // every write burst of the request has its response
    bursts = 0;
    responses = 0;
    foreach (aw_log_addr[j])
      if (aw_log_addr[j] >= req.base && aw_log_addr[j] < req.base + req.span) bursts++;
    foreach (b_log_addr[j])
      if (b_log_addr[j] >= req.base && b_log_addr[j] < req.base + req.span) responses++;
    if (responses != bursts) begin
      error($sformatf(
            "store at %h done with %0d of %0d write responses", req.base, responses, bursts));
    end
    check_bursts(req, 1'b1, req.resp == AXI_RESP_OKAY);

    if (req.resp != AXI_RESP_OKAY) begin
      logic [AXI_ADDR_W-1:0] expected_addr;
      longint unsigned error_cycle;
      int unsigned late;
      stream_errors++;
      if (stream_accepted > stream_done) stream_errors_overlapped++;
      expected_addr = '1;
      error_cycle   = 0;
      foreach (write_error_log[j]) begin
        if (write_error_log[j] >= req.base && write_error_log[j] < req.base + req.span) begin
          expected_addr = write_error_log[j];
          error_cycle   = write_error_cycle[j];
          break;
        end
      end
      late = 0;
      foreach (aw_log_addr[j]) begin
        if (aw_log_addr[j] >= req.base && aw_log_addr[j] < req.base + req.span &&
            aw_log_cycle[j] > error_cycle + 1)
          late++;
      end
      if (late > WRITE_STOP_BURSTS) error($sformatf("%0d write bursts after the error", late));
      if (!st_done.first_error) error("store error without the first error mark");
      if (st_done.status.code != ST_AXI_ERROR || !st_done.status.axi_write ||
          st_done.status.axi_resp != req.resp || st_done.status.err_addr != expected_addr) begin
        error($sformatf("store error status %p, expected address %h", st_done.status, expected_addr
              ));
      end
    end else begin
      if (st_done.status != job_status_t'{code: ST_DONE, default: '0}) begin
        error($sformatf("store status %p of the store at %h", st_done.status, req.base));
      end
      if (st_done.first_error) error("store first error mark without an error");
      for (int i = 0; i < (1 << req.log_n); i++) begin
        logic [255:0] written;
        written = mem_slot(req_addr(req, i));
        if (written != 256'(store_mem[buffer][req_spad(req, i)])) begin
          error($sformatf("element %0d of the store at %h", i, req.base));
          break;
        end
      end
      stream_checked++;
    end

    // no write outside the request, failed or not
    near_lines(req, lines);
    foreach (lines[k]) begin
      if (guard_mem.exists(lines[k])) begin
        if (mem_line(lines[k] << 6) != guard_mem[lines[k]]) begin
          error($sformatf("memory line %h next to the store at %h", lines[k] << 6, req.base));
        end
        guard_mem.delete(lines[k]);
      end
    end
    stores_done++;
  endtask

  always @(posedge clk) begin
    if (rst_n && stream_on) begin
      // clients pick their next store after the read-done of the one before
      if (st_valid && st_ready) begin
        if (stream_reads_seen + int'(st_read_done) != stream_accepted) begin
          error("store accepted before the read-done of the store before it");
        end
        stream_accepted++;
      end
      if (st_read_done) stream_reads_seen++;
      if (stream_accepted - stream_done > stream_open_max) begin
        stream_open_max = stream_accepted - stream_done;
      end
      if (stream_accepted - stream_done > OPEN_STORES) begin
        error($sformatf("%0d stores open", stream_accepted - stream_done));
      end
      if (st_done_valid) check_stream_done();
    end
  end

  // The driver does not wait for done events. Both buffers are filled once and left alone, so
  // the expected data of a store is still at hand when its done event comes.
  task automatic run_store_stream(input int unsigned count, input bit allow_faults,
                                  input int unsigned tile_percent, input bit rate_groups,
                                  output longint unsigned cycles);
    longint unsigned start;
    fill_store(0);
    fill_store(1);
    stream_pending.delete();
    stream_buffer.delete();
    guard_mem.delete();
    stream_accepted = 0;
    stream_done = 0;
    stream_reads = read_done_pulses;
    stream_reads_seen = 0;
    stream_on = 1'b1;
    start = cycle;
    for (int k = 0; k < count; k++) begin
      transfer_t req;
      bit fail;
      fail = allow_faults && chance(store_error_percent);
      req.slot = JOB_ID_W'(k);
      if (rate_groups) plan_rate_group(req);
      else plan_request(req, chance(tile_percent), fail && chance(50));
      prepare_stream_store(req, fail);
      stream_pending.push_back(req);
      stream_buffer.push_back(k % 2);
      st_valid <= 1'b1;
      st <= '0;
      st.slot <= req.slot;
      st.addr <= req.base;
      st.log_n <= LOG_N_W'(req.log_n);
      st.buf_sel <= 1'(k % 2);
      st.tile <= req.tile;
      st.log_rows <= LOG_N_W'(req.log_rows);
      st.log_pitch <= LOG_N_W'(req.log_pitch);
      st.bitrev <= req.bitrev;
      st.tile_shrink <= 2'(req.tile_shrink);
      st.spad_base <= SPAD_BASE_W'(req.spad_base);
      st.index_base <= INDEX_W'(req.index_base);
      do @(posedge clk); while (!st_ready);
      if (k == 0) start = cycle;
      if (is_group(req)) group_kinds[1][req.tile_shrink][req.bitrev]++;
      if (req.tile) tile_stores++;
    end
    st_valid <= 1'b0;
    st <= '0;
    while (stream_done != count) @(posedge clk);
    cycles = cycle - start;
    stream_on = 1'b0;
    if (read_done_pulses - stream_reads != count) begin
      error($sformatf("%0d read-done pulses for %0d stores", read_done_pulses - stream_reads, count
            ));
    end
    if (guard_mem.size() != 0) error("lines next to a store left unchecked");
  endtask

  // descriptor fetches
  task automatic run_fetches(input int unsigned count);
    for (int k = 0; k < count; k++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [1:0] resp;
      addr = allocate(128) & ~64'h7f;
      mem[addr>>6] = random_line();
      mem[(addr>>6)+1] = random_line();
      resp = AXI_RESP_OKAY;
      if (chance(15)) begin
        window_t w;
        w.lo   = addr;
        w.hi   = addr + 127;
        w.resp = random_err();
        read_windows.push_back(w);
        resp = w.resp;
        fetch_errors++;
      end
      repeat ($urandom_range(30)) @(posedge clk);
      dfetch_valid <= 1'b1;
      dfetch_addr  <= addr;
      do @(posedge clk); while (!dfetch_ready);
      dfetch_valid <= 1'b0;
      for (int beat = 0; beat < 2; beat++) begin
        do @(posedge clk); while (!desc_valid);
        last_progress = cycle;
        if (desc_last != (beat == 1)) error("descriptor last flag");
        if (desc_resp != resp) error("descriptor response");
        if (resp == AXI_RESP_OKAY && desc_data != mem_line(addr + 64 * beat)) begin
          error($sformatf("descriptor beat %0d data", beat));
        end
      end
    end
  endtask

  // status writes
  task automatic run_status(input int unsigned count);
    for (int k = 0; k < count; k++) begin
      logic [AXI_ADDR_W-1:0] addr;
      logic [AXI_DATA_W-1:0] original;
      logic [AXI_DATA_W-1:0] expected;
      logic [95:0] data;
      logic [1:0] resp;
      addr = allocate(64);
      original = random_line();
      mem[addr>>6] = original;
      data = {$urandom(), $urandom(), $urandom()};
      resp = AXI_RESP_OKAY;
      if (chance(15)) begin
        window_t w;
        w.lo   = addr;
        w.hi   = addr + 63;
        w.resp = random_err();
        write_windows.push_back(w);
        resp = w.resp;
        status_errors++;
      end
      repeat ($urandom_range(60)) @(posedge clk);
      swr_valid <= 1'b1;
      swr_addr  <= addr;
      swr_data  <= data;
      do @(posedge clk); while (!swr_ready);
      swr_valid <= 1'b0;
      do @(posedge clk); while (!swr_done_valid);
      last_progress = cycle;
      if (swr_done_resp != resp) error("status write response");
      expected = original;
      expected[127:32] = data;
      if (mem_line(addr) != expected) error("status write bytes");
    end
  endtask

  // sequence
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    loads_done = 0;
    stores_done = 0;
    next_region = 64'h0000_1234_0000_0000;
    ld_valid = 1'b0;
    ld = '0;
    st_valid = 1'b0;
    st = '0;
    dfetch_valid = 1'b0;
    dfetch_addr = '0;
    swr_valid = 1'b0;
    swr_addr = '0;
    swr_data = '0;
    for (int t = 0; t < TARGETS; t++) target_busy[t] = 1'b0;
    request_gaps = 1'b1;
    tag_watch = 1'b0;
    stream_on = 1'b0;
    stream_open_max = 0;
    stream_checked = 0;
    stream_errors = 0;
    stream_errors_overlapped = 0;
    load_error_percent = 15;
    store_error_percent = 15;
    straddle_percent = 15;
    errors_high = 1'b0;
    group_percent = 0;
    ar_ready_percent = 80;
    r_idle_percent = 20;
    r_latency_min = 1;
    r_latency_max = 200;
    aw_ready_percent = 80;
    w_ready_percent = 80;
    b_latency_min = 1;
    b_latency_max = 60;
    repeat (RESET_CYCLES) @(posedge clk);
    if (arvalid || awvalid || wvalid || rready || bready) error("handshake signal high in reset");
    rst_n <= 1'b1;

    fork
      run_loads(LOADS, 1'b1, 1'b0, TILE_PERCENT);
      run_stores(STORES, 1'b1, 1'b0, 1'b0, TILE_PERCENT);
      run_fetches(FETCHES);
      run_status(STATUS_WRITES);
    join
    $display(
        "random phase: %0d loads (%0d non-canonical, %0d read errors), %0d stores (%0d write errors)",
        loads_done, loads_non_canonical, load_errors, stores_done, store_errors);
    $display(
        "  %0d fetches (%0d errors), %0d status writes (%0d errors), %0d read bursts at most outstanding",
        FETCHES, fetch_errors, STATUS_WRITES, status_errors, max_read_outstanding);

    // full-size transfers against a fixed 150-cycle latency and no stalls
    repeat (300) @(posedge clk);
    ar_ready_percent = 100;
    r_idle_percent = 0;
    r_latency_min = FAST_LATENCY;
    r_latency_max = FAST_LATENCY;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_latency_min = 20;
    b_latency_max = 20;
    begin
      transfer_t req;
      longint unsigned start;
      req.slot = 2'd3;
      req.target = 0;
      req.log_n = LOG_ONCHIP;
      req.bitrev = 1'b0;
      req.tile = 1'b0;
      req.log_rows = 0;
      req.log_pitch = 0;
      req.index_base = 0;
      req.span = 32 * ELEMENTS;
      req.base = allocate(32 * ELEMENTS);
      req.code = ST_DONE;
      req.index = 0;
      req.resp = AXI_RESP_OKAY;
      for (int i = 0; i < ELEMENTS; i++) set_slot(req.base + 32 * i, random_canonical());
      for (int a = 0; a < ELEMENTS; a++) load_count[0][a] = 0;
      target_busy[0] = 1'b1;
      loads_pending.push_back(req);
      @(posedge clk);
      ld_valid <= 1'b1;
      ld <= '{slot: req.slot, addr: req.base, log_n: LOG_N_W'(LOG_ONCHIP), default: '0};
      do @(posedge clk); while (!ld_ready);
      start = cycle;
      ld_valid <= 1'b0;
      while (loads_pending.size() != 0) @(posedge clk);
      $display("load of %0d beats: %0d cycles", ELEMENTS / 2, cycle - start);
      if (cycle - start > ELEMENTS / 2 + FAST_LATENCY + FAST_SLACK)
        error("load below one beat per cycle");
    end
    run_stores(1, 1'b0, 1'b1, 1'b1, 0);
    run_stores(2, 1'b0, 1'b1, 1'b1, 100);

    // tile loads back to back, so the data tags are reused as soon as their bursts end
    begin
      int unsigned bursts;
      longint unsigned idle;
      request_gaps = 1'b0;
      tag_idle = 0;
      tag_idle_at_full = 0;
      tag_idle_at_last = 0;
      tag_watch_ars = 0;
      tag_watch = 1'b1;
      run_loads(RATE_TILE_LOADS, 1'b0, 1'b1, 100);
      tag_watch = 1'b0;
      request_gaps = 1'b1;
      bursts = RATE_TILE_LOADS << (LOG_ONCHIP - 3);
      idle = tag_idle_at_last - tag_idle_at_full;
      $display("tile loads: %0d bursts, %0d idle tag cycles after the first %0d bursts", bursts,
               idle, DATA_TAGS);
      if (tag_watch_ars != bursts)
        error($sformatf("%0d read bursts for %0d rows", tag_watch_ars, bursts));
      if (idle > TAG_TURNAROUND * (bursts - DATA_TAGS)) error("data tags left idle");
    end

    // long response latencies fill the tag pool and the write response queue
    r_latency_min = 400;
    r_latency_max = 500;
    b_latency_min = 400;
    b_latency_max = 500;
    fork
      run_loads(6, 1'b0, 1'b1, TILE_PERCENT);
      run_stores(2, 1'b0, 1'b1, 1'b0, TILE_PERCENT);
    join

    // reset in the middle of traffic leaves nothing behind
    fork
      run_loads(4, 1'b0, 1'b0, TILE_PERCENT);
      run_stores(1, 1'b0, 1'b0, 1'b0, TILE_PERCENT);
    join_none
    repeat (100) @(posedge clk);
    disable fork;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    loads_pending.delete();
    for (int t = 0; t < TARGETS; t++) target_busy[t] = 1'b0;
    ld_valid <= 1'b0;
    st_valid <= 1'b0;
    rst_n <= 1'b1;
    ar_ready_percent = 70;
    r_idle_percent = 30;
    r_latency_min = 1;
    r_latency_max = 100;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    b_latency_min = 1;
    b_latency_max = 40;
    fork
      run_loads(20, 1'b1, 1'b0, TILE_PERCENT);
      run_stores(10, 1'b1, 1'b0, 1'b0, TILE_PERCENT);
    join

    // tiles only, across 4 GiB boundaries, with bus errors above the boundary
    load_error_percent = 40;
    store_error_percent = 50;
    straddle_percent = 100;
    errors_high = 1'b1;
    fork
      run_loads(16, 1'b1, 1'b0, 100);
      run_stores(10, 1'b1, 1'b0, 1'b0, 100);
    join

    // groups of every row length, at any spad_base, transposed or not
    load_error_percent  = 15;
    store_error_percent = 15;
    straddle_percent    = 10;
    errors_high         = 1'b0;
    group_percent       = 100;
    fork
      run_loads(GROUP_LOADS, 1'b1, 1'b0, 100);
      run_stores(GROUP_STORES, 1'b1, 1'b0, 1'b0, 100);
    join
    group_percent = 0;

    // back-to-back stores, their done events in order, errors while later stores are open
    store_error_percent = 30;
    straddle_percent = 15;
    b_latency_min = 40;
    b_latency_max = 200;
    begin
      longint unsigned cycles;
      fork
        run_loads(20, 1'b1, 1'b0, TILE_PERCENT);
        run_store_stream(STREAM_STORES, 1'b1, TILE_PERCENT, 1'b0, cycles);
      join
      group_percent = 100;
      run_store_stream(STREAM_STORES, 1'b1, 100, 1'b0, cycles);
      group_percent = 0;
      $display("store stream: %0d stores checked, %0d write errors (%0d with a later store open)",
               stream_checked, stream_errors, stream_errors_overlapped);
      $display("  at most %0d stores open", stream_open_max);
      if (stream_checked == 0 || stream_errors == 0 || stream_errors_overlapped == 0) begin
        error("a back-to-back store outcome was never exercised");
      end

      // 32-beat groups against a fixed response latency
      aw_ready_percent = 100;
      w_ready_percent = 100;
      b_latency_min = RATE_B_LATENCY;
      b_latency_max = RATE_B_LATENCY;
      stream_open_max = 0;
      run_store_stream(RATE_GROUPS, 1'b0, 100, 1'b1, cycles);
      $display("%0d group stores back to back: %0d cycles, at most %0d open", RATE_GROUPS, cycles,
               stream_open_max);
      if (stream_open_max != OPEN_STORES) error("group stores did not overlap to the open limit");
      if (cycles > RATE_GROUPS * (32 + RATE_B_LATENCY + FAST_SLACK) / OPEN_STORES +
          RATE_B_LATENCY + FAST_SLACK) begin
        error("group stores do not overlap their write responses");
      end
      aw_ready_percent = 70;
      w_ready_percent = 70;
      b_latency_min = 1;
      b_latency_max = 40;
    end

    $display("groups: %0d loads checked (%0d non-canonical, %0d read errors), %0d stores checked",
             group_loads_checked, group_loads_non_canonical, group_load_errors,
             group_stores_checked);
    $display("  (%0d write errors)", group_store_errors);
    for (int d = 0; d < 2; d++) begin
      for (int t = 0; t < 3; t++) begin
        for (int b = 0; b < 2; b++) begin
          if (group_kinds[d][t][b] == 0) begin
            error($sformatf(
                  "no group %s with tile_shrink %0d and bitrev %0d", d ? "store" : "load", t, b));
          end
        end
      end
    end
    if (group_loads_checked == 0 || group_loads_non_canonical == 0 || group_load_errors == 0 ||
        group_stores_checked == 0 || group_store_errors == 0) begin
      error("a group load or store outcome was never exercised");
    end

    if (loads_checked_data == 0 || loads_non_canonical == 0 || load_errors == 0 ||
        store_errors == 0) begin
      error("a load or store outcome was never exercised");
    end
    if (tile_loads_checked == 0 || tile_loads_non_canonical == 0 || tile_load_errors == 0 ||
        tile_stores == 0 || tile_store_errors == 0 || load_errors_high == 0 ||
        store_errors_high == 0) begin
      error("a tile load or store outcome was never exercised");
    end
    $display("tiles: %0d loads (%0d checked, %0d non-canonical, %0d read errors), %0d stores",
             tile_loads, tile_loads_checked, tile_loads_non_canonical, tile_load_errors,
             tile_stores);
    $display("  (%0d write errors), %0d tile bursts checked", tile_store_errors,
             tile_bursts_checked);
    $display("bus errors above a 4 GiB boundary: %0d loads, %0d stores", load_errors_high,
             store_errors_high);
    if (errors != 0) $error("dma test failed, %0d errors", errors);
    else $display("dma test passed, %0d loads, %0d stores", loads_done, stores_done);
    $finish;
  end

endmodule
