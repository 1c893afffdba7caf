module bnt_axi_mem
  import bnt_tb_pkg::*;
#(
    parameter int MAX_BURST = MAX_BURST_BEATS,
    parameter int DESC_ALIGN_SHIFT = DESC_SHIFT,
    parameter int DESC_BEATS = DESC_FETCH_BEATS,
    parameter logic [AXI_STRB_W-1:0] STATUS_STRB = STRB_STATUS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cycle_t                   i_cycle,
    input  id_t                      i_axi_awid,
    input  addr_t                    i_axi_awaddr,
    input  len_t                     i_axi_awlen,
    input  logic   [ AXI_SIZE_W-1:0] i_axi_awsize,
    input  logic   [AXI_BURST_W-1:0] i_axi_awburst,
    input  logic                     i_axi_awvalid,
    output logic                     o_axi_awready,
    input  beat_t                    i_axi_wdata,
    input  strb_t                    i_axi_wstrb,
    input  logic                     i_axi_wlast,
    input  logic                     i_axi_wvalid,
    output logic                     o_axi_wready,
    output id_t                      o_axi_bid,
    output resp_t                    o_axi_bresp,
    output logic                     o_axi_bvalid,
    input  logic                     i_axi_bready,
    input  id_t                      i_axi_arid,
    input  addr_t                    i_axi_araddr,
    input  len_t                     i_axi_arlen,
    input  logic   [ AXI_SIZE_W-1:0] i_axi_arsize,
    input  logic   [AXI_BURST_W-1:0] i_axi_arburst,
    input  logic                     i_axi_arvalid,
    output logic                     o_axi_arready,
    output id_t                      o_axi_rid,
    output beat_t                    o_axi_rdata,
    output resp_t                    o_axi_rresp,
    output logic                     o_axi_rlast,
    output logic                     o_axi_rvalid,
    input  logic                     i_axi_rready
);

  localparam int PERCENT = 100;
  localparam logic [63:0] SEED_MIX = 64'h9e37_79b9_7f4a_7c15;
  localparam logic [63:0] SCRAMBLE = 64'h2545_f491_4f6c_dd1d;
  localparam int CHUNK_BEATS = 1 << 22;

  // behaviour set by the script
  int unsigned rd_latency = 1;
  int unsigned wr_latency = 1;
  int unsigned stall_pct = 0;
  bit reorder = 1'b0;
  bit write_order = 1'b0;
  logic [63:0] rng_state = SEED_MIX;
  error_rule_t error_rules[$];
  delay_rule_t delay_rules[$];
  order_rule_t order_rules[$];

  // contents, one entry per 64-byte beat
  beat_t memory[addr_t];

  // Large buffers are held in dense two-state arrays instead, because the sparse array costs
  // several times the data per beat. Each array holds one chunk of a region, because the
  // simulator refused a single array of 1 GiB.
  region_t regions[$];
  bit [AXI_DATA_W-1:0] dense[int][];

  // bursts that touch the watched range
  addr_t watch_lo = '1;
  addr_t watch_hi = '0;
  bit watch_write = 1'b0;
  int unsigned watch_hits = 0;

  // read bursts held on AR, set by the script and taken at the next edge
  addr_t hold_lo = '1;
  addr_t hold_hi = '0;
  bit hold_reads = 1'b0;
  addr_t hold_lo_r = '1;
  addr_t hold_hi_r = '0;
  logic hold_reads_r = 1'b0;

  // transactions in flight
  write_addr_t write_addrs[$];
  write_beat_t write_beats[$];
  write_resp_t write_resps[$];
  read_burst_t read_bursts[$];
  logic [31:0] next_tag;

  // In write order mode a burst's data waits here until its response is given, so bursts of
  // different IDs reach memory in the order of their responses.
  write_beat_t held_beats[logic [31:0]][$];
  logic [31:0] next_write_tag;

  // error responses in the order the block took them
  error_event_t error_events[$];

  // completed status writes and descriptor fetches
  cycle_t status_cycles[$];
  int unsigned status_count;
  cycle_t fetch_cycles[$];

  int unsigned protocol_errors = 0;

  // registered outputs
  logic awready_r;
  logic wready_r;
  logic arready_r;
  logic bvalid_r;
  id_t bid_r;
  resp_t bresp_r;
  logic bstatus_r;
  addr_t baddr_r;
  len_t blen_r;
  cycle_t bissued_r;
  logic rvalid_r;
  id_t rid_r;
  beat_t rdata_r;
  resp_t rresp_r;
  logic rlast_r;
  logic [31:0] rtag_r;

  // commit-time findings, one cycle wide
  logic wlast_error_r;
  logic status_addr_error_r;
  logic [7:0] reads_outstanding_r;
  logic w_first_r;

  wire aw_hs = i_axi_awvalid && o_axi_awready;
  wire w_hs = i_axi_wvalid && o_axi_wready;
  wire b_hs = o_axi_bvalid && i_axi_bready;
  wire ar_hs = i_axi_arvalid && o_axi_arready;
  wire r_hs = o_axi_rvalid && i_axi_rready;

  // the memory is reset with the block, so it offers nothing while reset is low
  assign o_axi_awready = awready_r && i_rst_n;
  assign o_axi_wready = wready_r && i_rst_n;
  // A held burst keeps ARREADY low from the cycle it is offered, so ready depends on the
  // address. The hold itself changes only at an edge, because a script command runs in the same
  // time step as the edge and would race the block's sampling of ARREADY.
  assign o_axi_arready = arready_r && i_rst_n &&
      !(hold_reads_r && touches(i_axi_araddr, i_axi_arlen, hold_lo_r, hold_hi_r));
  assign o_axi_bvalid = bvalid_r && i_rst_n;
  assign o_axi_bid = bid_r;
  assign o_axi_bresp = bresp_r;
  assign o_axi_rvalid = rvalid_r && i_rst_n;
  assign o_axi_rid = rid_r;
  assign o_axi_rdata = rdata_r;
  assign o_axi_rresp = rresp_r;
  assign o_axi_rlast = rlast_r;

  // script interface
  function automatic void configure(int unsigned read_latency, int unsigned write_latency,
                                    int unsigned stall_percent, bit reorder_ids, int unsigned seed,
                                    bit write_order_ids = 1'b0);
    rd_latency = read_latency;
    wr_latency = write_latency;
    stall_pct = stall_percent;
    reorder = reorder_ids;
    write_order = write_order_ids;
    rng_state = {32'h0, seed} ^ SEED_MIX;
  endfunction

  function automatic void add_region(addr_t base, addr_t bytes);
    addr_t first = base >> BEAT_SHIFT;
    addr_t left = (bytes + (addr_t'(1) << BEAT_SHIFT) - 1) >> BEAT_SHIFT;
    while (left > 0) begin
      addr_t count = left < addr_t'(CHUNK_BEATS) ? left : addr_t'(CHUNK_BEATS);
      int key = regions.size();
      dense[key] = new[int'(count)];
      regions.push_back('{first: first, count: count, key: addr_t'(key)});
      first += count;
      left -= count;
    end
  endfunction

  function automatic int region_of(addr_t index);
    foreach (regions[i]) begin
      if (index >= regions[i].first && index - regions[i].first < regions[i].count) return i;
    end
    return -1;
  endfunction

  function automatic beat_t load(addr_t index);
    int position = region_of(index);
    if (position >= 0) return dense[int'(regions[position].key)][index-regions[position].first];
    return memory.exists(index) ? memory[index] : '0;
  endfunction

  function automatic void store(addr_t index, beat_t data);
    int position = region_of(index);
    if (position >= 0) dense[int'(regions[position].key)][index-regions[position].first] = data;
    else memory[index] = data;
  endfunction

  function automatic void preload(addr_t addr, beat_t data);
    store(addr >> BEAT_SHIFT, data);
  endfunction

  function automatic beat_t peek(addr_t addr);
    return load(addr >> BEAT_SHIFT);
  endfunction

  // the rule answers OKAY to the first skip bursts that touch it, and holds its error response
  // back by delay cycles
  function automatic void add_error(addr_t lo, addr_t hi, bit write, resp_t resp,
                                    int unsigned skip = 0, int unsigned delay = 0);
    error_rules.push_back('{lo: lo, hi: hi, write: write, resp: resp, skip: skip, delay: delay});
  endfunction

  function automatic void add_delay(addr_t lo, addr_t hi, bit write, int unsigned cycles);
    delay_rules.push_back('{lo: lo, hi: hi, write: write, cycles: cycles});
  endfunction

  function automatic void clear_delays();
    delay_rules.delete();
  endfunction

  function automatic void add_order(addr_t first_lo, addr_t first_hi, addr_t later_lo,
                                    addr_t later_hi);
    order_rules.push_back('{first_lo: first_lo, first_hi: first_hi, later_lo: later_lo,
                          later_hi: later_hi, default: '0});
  endfunction

  function automatic void clear_error_events();
    error_events.delete();
  endfunction

  function automatic void watch(addr_t lo, addr_t hi, bit write);
    watch_lo = lo;
    watch_hi = hi;
    watch_write = write;
    watch_hits = 0;
  endfunction

  function automatic void hold(addr_t lo, addr_t hi);
    hold_lo = lo;
    hold_hi = hi;
    hold_reads = 1'b1;
  endfunction

  function automatic void release_hold();
    hold_reads = 1'b0;
  endfunction

  function automatic bit touches(addr_t addr, len_t len, addr_t lo, addr_t hi);
    addr_t last_byte = addr + ((addr_t'(len) + 1) << BEAT_SHIFT) - 1;
    return addr <= hi && last_byte >= lo;
  endfunction

  function automatic void clear_errors();
    error_rules.delete();
  endfunction

  // xorshift64*, the same sequence under every simulator
  function automatic logic [31:0] random_word();
    logic [63:0] product;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    product   = rng_state * SCRAMBLE;
    return product[63:32];
  endfunction

  function automatic bit stall();
    if (stall_pct == 0) return 1'b0;
    return (random_word() % PERCENT) < stall_pct;
  endfunction

  function automatic resp_t burst_resp(addr_t addr, len_t len, bit write,
                                       output int unsigned delay);
    resp_t resp = AXI_RESP_OKAY;
    delay = 0;
    foreach (error_rules[i]) begin
      if (error_rules[i].write == write && touches(
              addr, len, error_rules[i].lo, error_rules[i].hi
          )) begin
        if (error_rules[i].skip > 0) error_rules[i].skip = error_rules[i].skip - 1;
        else if (resp == AXI_RESP_OKAY) begin
          resp  = error_rules[i].resp;
          delay = error_rules[i].delay;
        end
      end
    end
    return resp;
  endfunction

  function automatic int unsigned burst_delay(addr_t addr, len_t len, bit write);
    int unsigned cycles = 0;
    foreach (delay_rules[i]) begin
      if (delay_rules[i].write == write && touches(addr, len, delay_rules[i].lo, delay_rules[i].hi)
          && delay_rules[i].cycles > cycles) begin
        cycles = delay_rules[i].cycles;
      end
    end
    return cycles;
  endfunction

  function automatic cycle_t due_cycle(int unsigned latency);
    return i_cycle + (latency > 0 ? cycle_t'(latency) - 1 : cycle_t'(0));
  endfunction

  // the oldest entry of each ID may go next
  function automatic bit oldest_of_id(int position, bit write);
    id_t id = write ? write_resps[position].id : read_bursts[position].id;
    for (int k = 0; k < position; k++) begin
      if (write && write_resps[k].id == id) return 1'b0;
      if (!write && read_bursts[k].id == id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick_read();
    int candidates[$];
    foreach (read_bursts[i]) begin
      if (!reorder && i > 0) break;
      if (read_bursts[i].due <= i_cycle && oldest_of_id(i, 1'b0)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_word()%candidates.size()];
  endfunction

  function automatic int pick_write_resp();
    int candidates[$];
    foreach (write_resps[i]) begin
      if (!reorder && !write_order && i > 0) break;
      if (write_resps[i].due <= i_cycle && oldest_of_id(i, 1'b1)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[random_word()%candidates.size()];
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int k = 0; k < AXI_DATA_W / 32; k++) value[k*32+:32] = random_word();
    return value;
  endfunction

  function automatic void apply_beat(addr_t index, write_beat_t beat);
    beat_t merged = load(index);
    if (beat.strb == STRB_ALL) merged = beat.data;
    else begin
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (beat.strb[b]) merged[b*8+:8] = beat.data[b*8+:8];
      end
    end
    store(index, merged);
  endfunction

  // W beats are taken in AW order once the whole burst is here, in either order of arrival
  task automatic commit_writes();
    while (write_addrs.size() > 0 && write_beats.size() > int'(write_addrs[0].len)) begin
      write_addr_t burst = write_addrs.pop_front();
      logic status = 1'b0;
      int unsigned latency = wr_latency + burst.delay;
      for (int k = 0; k <= int'(burst.len); k++) begin
        write_beat_t beat = write_beats.pop_front();
        addr_t index = (burst.addr >> BEAT_SHIFT) + addr_t'(k);
        if (beat.last != (k == int'(burst.len))) wlast_error_r <= 1'b1;
        if (burst.len == 0 && beat.strb == STATUS_STRB) status = 1'b1;
        if (burst.resp != AXI_RESP_OKAY) continue;
        if (write_order) held_beats[next_write_tag].push_back(beat);
        else apply_beat(index, beat);
      end
      if (status && burst.addr[DESC_ALIGN_SHIFT-1:0] != '0) status_addr_error_r <= 1'b1;
      if (write_order) latency += random_word() % (wr_latency + 1);
      write_resps.push_back('{id: burst.id, addr: burst.addr, len: burst.len, resp: burst.resp,
                            status: status, due: due_cycle(latency), issued: burst.issued,
                            tag: next_write_tag});
      next_write_tag = next_write_tag + 1;
    end
  endtask

  // held data reaches memory when its response is given
  function automatic void release_write(write_resp_t burst);
    write_beat_t beats[$];
    if (!held_beats.exists(burst.tag)) return;
    beats = held_beats[burst.tag];
    foreach (beats[k]) apply_beat((burst.addr >> BEAT_SHIFT) + addr_t'(k), beats[k]);
    held_beats.delete(burst.tag);
  endfunction

  // write ordering between ranges, checked while the write address is offered
  function automatic void track_orders();
    if (b_hs) begin
      foreach (order_rules[i]) begin
        if (touches(baddr_r, blen_r, order_rules[i].first_lo, order_rules[i].first_hi)) begin
          order_rules[i].first_open = order_rules[i].first_open - 1;
          order_rules[i].first_done = i_cycle;
        end
      end
    end
    if (i_axi_awvalid) begin
      foreach (order_rules[i]) begin
        bit first = touches(i_axi_awaddr, i_axi_awlen, order_rules[i].first_lo,
                            order_rules[i].first_hi);
        bit later = touches(i_axi_awaddr, i_axi_awlen, order_rules[i].later_lo,
                            order_rules[i].later_hi);
        if (later && order_rules[i].first_open > 0 ||
            first && order_rules[i].later_writes > 0) begin
          if (order_rules[i].violations == 0) begin
            $display("axi: write %h len %0d at cycle %0d breaks the order of %h and %h",
                     i_axi_awaddr, i_axi_awlen, i_cycle, order_rules[i].first_lo,
                     order_rules[i].later_lo);
          end
          order_rules[i].violations = order_rules[i].violations + 1;
        end
        if (aw_hs && first) begin
          order_rules[i].first_writes = order_rules[i].first_writes + 1;
          order_rules[i].first_open   = order_rules[i].first_open + 1;
        end
        if (aw_hs && later) begin
          if (order_rules[i].later_writes == 0) order_rules[i].later_start = i_cycle;
          order_rules[i].later_writes = order_rules[i].later_writes + 1;
        end
      end
    end
  endfunction

  task automatic accept_write_addr();
    int unsigned error_delay;
    resp_t resp = burst_resp(i_axi_awaddr, i_axi_awlen, 1'b1, error_delay);
    write_addrs.push_back('{id: i_axi_awid, addr: i_axi_awaddr, len: i_axi_awlen, resp: resp,
                          issued: i_cycle,
                          delay: error_delay + burst_delay(i_axi_awaddr, i_axi_awlen, 1'b1)});
  endtask

  task automatic accept_read_addr();
    int unsigned error_delay;
    resp_t resp = burst_resp(i_axi_araddr, i_axi_arlen, 1'b0, error_delay);
    int unsigned latency = rd_latency + error_delay + burst_delay(i_axi_araddr, i_axi_arlen, 1'b0);
    read_bursts.push_back('{id: i_axi_arid, addr: i_axi_araddr, len: i_axi_arlen, resp: resp,
                          tag: next_tag, due: due_cycle(latency), issued: i_cycle, beat: '0});
    next_tag = next_tag + 1;
  endtask

  task automatic retire_read_beat();
    foreach (read_bursts[i]) begin
      if (read_bursts[i].tag == rtag_r) begin
        if (read_bursts[i].beat == '0 && read_bursts[i].resp != AXI_RESP_OKAY) begin
          error_events.push_back('{arrived: i_cycle, issued: read_bursts[i].issued, write: 1'b0,
                                 addr: read_bursts[i].addr, len: read_bursts[i].len,
                                 resp: read_bursts[i].resp});
        end
        if (read_bursts[i].beat == {1'b0, read_bursts[i].len}) read_bursts.delete(i);
        else read_bursts[i].beat = read_bursts[i].beat + 1;
        return;
      end
    end
  endtask

  task automatic offer_read_beat();
    int position = pick_read();
    rvalid_r <= 1'b0;
    if (position >= 0 && !stall()) begin
      read_burst_t burst = read_bursts[position];
      addr_t address = burst.addr + (addr_t'(burst.beat) << BEAT_SHIFT);
      rvalid_r <= 1'b1;
      rid_r <= burst.id;
      rresp_r <= burst.resp;
      rlast_r <= burst.beat == {1'b0, burst.len};
      rtag_r <= burst.tag;
      rdata_r <= burst.resp == AXI_RESP_OKAY ? peek(address) : random_beat();
    end
  endtask

  task automatic offer_write_resp();
    int position = pick_write_resp();
    bvalid_r <= 1'b0;
    if (position >= 0 && !stall()) begin
      bvalid_r <= 1'b1;
      bid_r <= write_resps[position].id;
      bresp_r <= write_resps[position].resp;
      bstatus_r <= write_resps[position].status;
      baddr_r <= write_resps[position].addr;
      blen_r <= write_resps[position].len;
      bissued_r <= write_resps[position].issued;
      release_write(write_resps[position]);
      write_resps.delete(position);
    end
  endtask

  // transaction engine
  always @(posedge i_clk) begin
    wlast_error_r <= 1'b0;
    status_addr_error_r <= 1'b0;

    if (!i_rst_n) begin
      write_addrs.delete();
      write_beats.delete();
      write_resps.delete();
      read_bursts.delete();
      held_beats.delete();
      status_cycles.delete();
      status_count = 0;
      fetch_cycles.delete();
      next_tag = '0;
      next_write_tag = '0;
      foreach (order_rules[i]) order_rules[i].first_open = '0;
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      arready_r <= 1'b0;
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
      bid_r <= '0;
      bresp_r <= '0;
      bstatus_r <= 1'b0;
      baddr_r <= '0;
      blen_r <= '0;
      bissued_r <= '0;
      rid_r <= '0;
      rdata_r <= '0;
      rresp_r <= '0;
      rlast_r <= 1'b0;
      rtag_r <= '0;
      reads_outstanding_r <= '0;
    end else begin
      // write channels
      if (aw_hs && watch_write && touches(i_axi_awaddr, i_axi_awlen, watch_lo, watch_hi)) begin
        watch_hits = watch_hits + 1;
      end
      track_orders();
      if (aw_hs) accept_write_addr();
      if (w_hs) begin
        write_beats.push_back('{data: i_axi_wdata, strb: i_axi_wstrb, last: i_axi_wlast});
      end
      commit_writes();

      // write response
      if (b_hs) begin
        if (bresp_r != AXI_RESP_OKAY) begin
          error_events.push_back('{arrived: i_cycle, issued: bissued_r, write: 1'b1,
                                 addr: baddr_r, len: blen_r, resp: bresp_r});
        end
        if (bstatus_r) begin
          status_cycles.push_back(i_cycle);
          status_count = status_count + 1;
        end
      end
      if (!bvalid_r || i_axi_bready) offer_write_resp();

      // read address
      if (ar_hs && !watch_write && touches(i_axi_araddr, i_axi_arlen, watch_lo, watch_hi)) begin
        watch_hits = watch_hits + 1;
      end
      if (ar_hs && i_axi_arid == DESC_FETCH_ID) fetch_cycles.push_back(i_cycle);
      if (ar_hs) accept_read_addr();

      // read data
      if (r_hs) retire_read_beat();
      if (!rvalid_r || i_axi_rready) offer_read_beat();
      reads_outstanding_r <= 8'(read_bursts.size());

      // ready stalls
      awready_r <= !stall();
      wready_r <= !stall();
      arready_r <= !stall();
    end
  end

  always @(posedge i_clk) begin
    hold_reads_r <= hold_reads;
    hold_lo_r <= hold_lo;
    hold_hi_r <= hold_hi;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_first_r <= 1'b1;
    else if (w_hs) w_first_r <= i_axi_wlast;
  end

  // block outputs during reset
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_axi_awvalid && !i_axi_wvalid && !i_axi_arvalid)
  else begin
    protocol_errors++;
    $error("axi: VALID from the block during reset");
  end

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_axi_rready && !i_axi_bready)
  else begin
    protocol_errors++;
    $error("axi: RREADY or BREADY from the block during reset");
  end

  // handshake stability
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid && $stable(
      {i_axi_awid, i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst}
  ))
  else begin
    protocol_errors++;
    $error("axi: AW dropped or changed before AWREADY");
  end

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid && $stable(
      {i_axi_wdata, i_axi_wstrb, i_axi_wlast}
  ))
  else begin
    protocol_errors++;
    $error("axi: W dropped or changed before WREADY");
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid && $stable(
      {i_axi_arid, i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst}
  ))
  else begin
    protocol_errors++;
    $error("axi: AR dropped or changed before ARREADY");
  end

  // burst shape
  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_hs |-> i_axi_awburst == AXI_BURST_INCR && i_axi_awsize == AXI_SIZE_BEAT
      && 32'(i_axi_awlen) < MAX_BURST && i_axi_awaddr[BEAT_SHIFT-1:0] == '0
      && 13'(i_axi_awaddr[11:0]) + ((13'(i_axi_awlen) + 13'd1) << BEAT_SHIFT) <= 13'(PAGE_BYTES))
  else begin
    protocol_errors++;
    $error("axi: write burst addr %h len %0d size %0d burst %0d breaks the burst rules",
           $sampled(i_axi_awaddr), $sampled(i_axi_awlen), $sampled(i_axi_awsize),
           $sampled(i_axi_awburst));
  end

  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_hs |-> i_axi_arburst == AXI_BURST_INCR && i_axi_arsize == AXI_SIZE_BEAT
      && 32'(i_axi_arlen) < MAX_BURST && i_axi_araddr[BEAT_SHIFT-1:0] == '0
      && 13'(i_axi_araddr[11:0]) + ((13'(i_axi_arlen) + 13'd1) << BEAT_SHIFT) <= 13'(PAGE_BYTES))
  else begin
    protocol_errors++;
    $error("axi: read burst addr %h len %0d size %0d burst %0d breaks the burst rules",
           $sampled(i_axi_araddr), $sampled(i_axi_arlen), $sampled(i_axi_arsize),
           $sampled(i_axi_arburst));
  end

  a_desc_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_hs && i_axi_arid == DESC_FETCH_ID |->
      i_axi_arlen == len_t'(DESC_BEATS - 1) && i_axi_araddr[DESC_ALIGN_SHIFT-1:0] == '0)
  else begin
    protocol_errors++;
    $error("axi: descriptor fetch addr %h len %0d is not one aligned burst of %0d beats",
           $sampled(i_axi_araddr), $sampled(i_axi_arlen), DESC_BEATS);
  end

  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reads_outstanding_r <= 8'(MAX_READS_OUTSTANDING))
  else begin
    protocol_errors++;
    $error("axi: %0d read bursts outstanding", $sampled(reads_outstanding_r));
  end

  // write data
  a_w_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_hs |-> i_axi_wstrb == STRB_ALL || (i_axi_wstrb == STATUS_STRB && i_axi_wlast && w_first_r))
  else begin
    protocol_errors++;
    $error("axi: write strobes %h first %0d last %0d", $sampled(i_axi_wstrb), $sampled(w_first_r),
           $sampled(i_axi_wlast));
  end

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wlast_error_r)
  else begin
    protocol_errors++;
    $error("axi: WLAST not on exactly the last beat of its burst");
  end

  a_status_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !status_addr_error_r)
  else begin
    protocol_errors++;
    $error("axi: status write outside the first 64 bytes of a descriptor");
  end

endmodule
