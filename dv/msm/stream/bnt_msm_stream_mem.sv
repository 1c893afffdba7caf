module bnt_msm_stream_mem
  import bnt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  AXI_ID_W-1:0] i_axi_awid,
    input  logic [AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [           7:0] i_axi_awlen,
    input  logic [           2:0] i_axi_awsize,
    input  logic [           1:0] i_axi_awburst,
    input  logic                  i_axi_awvalid,
    output logic                  o_axi_awready,
    input  logic [AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [AXI_STRB_W-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,
    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    output logic [  AXI_ID_W-1:0] o_axi_bid,
    output logic [           1:0] o_axi_bresp,
    output logic                  o_axi_bvalid,
    input  logic                  i_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_arid,
    input  logic [AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [           7:0] i_axi_arlen,
    input  logic [           2:0] i_axi_arsize,
    input  logic [           1:0] i_axi_arburst,
    input  logic                  i_axi_arvalid,
    output logic                  o_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [           1:0] o_axi_rresp,
    output logic                  o_axi_rlast,
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready
);

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    int unsigned len;
    logic [1:0] resp;
    longint unsigned due;
    int unsigned beat;
  } burst_t;

  typedef struct {
    addr_t addr;
    int unsigned len;
    logic [1:0] resp;
  } write_t;

  typedef struct {
    beat_t data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } write_beat_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned due;
  } response_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    bit write;
    logic [1:0] resp;
  } rule_t;

  localparam int unsigned PAGE = 4096;
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned MAX_BEATS = 32;

  // settings of the test
  int unsigned rd_latency = 1;
  int unsigned wr_latency = 1;
  int unsigned stall_pct = 0;
  bit oldest_first = 1'b0;
  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;
  rule_t rules[$];

  beat_t memory[addr_t];
  burst_t reads[$];
  write_t writes[$];
  write_beat_t write_beats[$];
  response_t responses[$];

  // start addresses of the bursts answered with an error, in the order of their first beat
  addr_t error_addrs[$];
  int unsigned protocol_errors = 0;
  int unsigned max_outstanding = 0;
  int unsigned bursts = 0;
  int unsigned interleaved = 0;
  int unsigned reordered = 0;
  int unsigned page_splits = 0;
  int unsigned desc_fetches = 0;
  int unsigned write_bursts = 0;
  longint unsigned cycle = 0;

  logic awready_r;
  logic wready_r;
  logic arready_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic rvalid_r;
  logic [AXI_ID_W-1:0] rid_r;
  beat_t rdata_r;
  logic [1:0] rresp_r;
  logic rlast_r;
  int unsigned rburst_r;
  logic [AXI_ID_W-1:0] last_rid_r;
  logic last_rlast_r;

  assign o_axi_awready = awready_r && i_rst_n;
  assign o_axi_wready = wready_r && i_rst_n;
  assign o_axi_arready = arready_r && i_rst_n;
  assign o_axi_bvalid = bvalid_r && i_rst_n;
  assign o_axi_bid = '0;
  assign o_axi_bresp = bresp_r;
  assign o_axi_rvalid = rvalid_r && i_rst_n;
  assign o_axi_rid = rid_r;
  assign o_axi_rdata = rdata_r;
  assign o_axi_rresp = rresp_r;
  assign o_axi_rlast = rlast_r;

  function automatic void configure(int unsigned read_latency, int unsigned write_latency,
                                    int unsigned stall_percent, int unsigned seed);
    rd_latency = read_latency;
    wr_latency = write_latency;
    stall_pct = stall_percent;
    rng_state = {32'h5eed_0000, seed} ^ 64'h9e37_79b9_7f4a_7c15;
  endfunction

  function automatic void add_error(addr_t lo, addr_t hi, bit write, logic [1:0] resp);
    rules.push_back('{lo: lo, hi: hi, write: write, resp: resp});
  endfunction

  function automatic void clear_errors();
    rules.delete();
    error_addrs.delete();
  endfunction

  function automatic void poke(addr_t addr, beat_t data);
    memory[addr>>6] = data;
  endfunction

  function automatic beat_t peek(addr_t addr);
    return memory.exists(addr >> 6) ? memory[addr>>6] : '0;
  endfunction

  // xorshift64*, the same sequence under every simulator
  function automatic logic [31:0] random_word();
    logic [63:0] product;
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    product   = rng_state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function automatic bit stall();
    return stall_pct != 0 && random_word() % 100 < stall_pct;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int k = 0; k < AXI_DATA_W / 32; k++) value[k*32+:32] = random_word();
    return value;
  endfunction

  function automatic logic [1:0] burst_resp(addr_t addr, int unsigned len, bit write);
    addr_t last = addr + addr_t'((len + 1) * 64) - 1;
    foreach (rules[i]) begin
      if (rules[i].write == write && addr <= rules[i].hi && last >= rules[i].lo) begin
        return rules[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void violation(string what);
    protocol_errors++;
    $display("axi: cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check_burst(addr_t addr, int unsigned len, logic [2:0] size,
                                      logic [1:0] burst, string channel);
    if (size != 3'd6 || burst != AXI_BURST_INCR) begin
      violation($sformatf("%s burst %h with size %0d type %0d", channel, addr, size, burst));
    end
    if (addr[5:0] != '0) violation($sformatf("%s burst %h not beat aligned", channel, addr));
    if (len >= MAX_BEATS) violation($sformatf("%s burst %h of %0d beats", channel, addr, len + 1));
    if ((addr % PAGE) + (len + 1) * 64 > PAGE) begin
      violation($sformatf("%s burst %h of %0d beats crosses 4 KiB", channel, addr, len + 1));
    end
  endfunction

  function automatic void accept_read();
    int unsigned len = int'(i_axi_arlen);
    check_burst(i_axi_araddr, len, i_axi_arsize, i_axi_arburst, "read");
    foreach (reads[i]) begin
      if (reads[i].id == i_axi_arid) begin
        violation($sformatf("read id %0d issued again while outstanding", i_axi_arid));
      end
    end
    if (i_axi_arid == DESC_TAG && len != 0) violation("descriptor fetch longer than one beat");
    if (i_axi_arid == DESC_TAG) desc_fetches++;
    if (i_axi_araddr % PAGE == 0) page_splits++;
    reads.push_back('{id: i_axi_arid, addr: i_axi_araddr, len: len,
                      resp: burst_resp(i_axi_araddr, len, 1'b0), due: cycle + rd_latency,
                      beat: 0});
    bursts++;
    if (reads.size() > MAX_READS) violation($sformatf("%0d reads outstanding", reads.size()));
    if (reads.size() > max_outstanding) max_outstanding = reads.size();
  endfunction

  // Any burst that is due may send its next beat, so ids interleave and overtake. With
  // oldest_first the oldest due burst goes first, as a memory controller would schedule.
  function automatic void offer_read();
    int candidates[$];
    int pick;
    rvalid_r <= 1'b0;
    foreach (reads[i]) if (reads[i].due <= cycle) candidates.push_back(i);
    if (candidates.size() == 0 || stall()) return;
    pick = oldest_first ? candidates[0] : candidates[random_word()%candidates.size()];
    if (pick != candidates[0]) reordered++;
    rvalid_r <= 1'b1;
    rid_r <= reads[pick].id;
    rresp_r <= reads[pick].resp;
    rlast_r <= reads[pick].beat == reads[pick].len;
    rdata_r <= reads[pick].resp == AXI_RESP_OKAY ?
        peek(reads[pick].addr + addr_t'(reads[pick].beat * 64)) : random_beat();
    rburst_r <= pick;
  endfunction

  function automatic void retire_read();
    int position = -1;
    foreach (reads[i]) if (reads[i].id == rid_r && position < 0) position = i;
    if (position < 0) begin
      violation("read beat without a burst");
      return;
    end
    if (reads[position].beat == 0 && reads[position].resp != AXI_RESP_OKAY) begin
      error_addrs.push_back(reads[position].addr);
    end
    if (!last_rlast_r && last_rid_r != rid_r) interleaved++;
    if (reads[position].beat == reads[position].len) reads.delete(position);
    else reads[position].beat++;
  endfunction

  function automatic void commit_writes();
    while (writes.size() > 0 && write_beats.size() > int'(writes[0].len)) begin
      write_t burst = writes.pop_front();
      for (int k = 0; k <= int'(burst.len); k++) begin
        write_beat_t beat = write_beats.pop_front();
        addr_t addr = burst.addr + addr_t'(k * 64);
        beat_t merged = peek(addr);
        if (beat.last != (k == int'(burst.len))) violation("WLAST misplaced");
        if (burst.resp != AXI_RESP_OKAY) continue;
        for (int b = 0; b < AXI_STRB_W; b++) if (beat.strb[b]) merged[b*8+:8] = beat.data[b*8+:8];
        poke(addr, merged);
      end
      responses.push_back('{resp: burst.resp, due: cycle + wr_latency});
    end
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reads.delete();
      writes.delete();
      write_beats.delete();
      responses.delete();
      awready_r <= 1'b0;
      wready_r <= 1'b0;
      arready_r <= 1'b0;
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
      last_rid_r <= '0;
      last_rlast_r <= 1'b1;
    end else begin
      if (i_axi_awvalid && o_axi_awready) begin
        check_burst(i_axi_awaddr, int'(i_axi_awlen), i_axi_awsize, i_axi_awburst, "write");
        write_bursts++;
        writes.push_back('{addr: i_axi_awaddr, len: int'(i_axi_awlen),
                           resp: burst_resp(i_axi_awaddr, int'(i_axi_awlen), 1'b1)});
      end
      if (i_axi_wvalid && o_axi_wready) begin
        write_beats.push_back('{data: i_axi_wdata, strb: i_axi_wstrb, last: i_axi_wlast});
      end
      commit_writes();

      if (o_axi_bvalid && i_axi_bready) bvalid_r <= 1'b0;
      if ((!bvalid_r || i_axi_bready) && responses.size() > 0 && responses[0].due <= cycle &&
          !stall()) begin
        bvalid_r <= 1'b1;
        bresp_r  <= responses[0].resp;
        void'(responses.pop_front());
      end

      if (i_axi_arvalid && o_axi_arready) accept_read();
      if (o_axi_rvalid && i_axi_rready) begin
        retire_read();
        last_rid_r   <= rid_r;
        last_rlast_r <= rlast_r;
      end
      if (!rvalid_r || i_axi_rready) offer_read();

      awready_r <= !stall();
      wready_r  <= !stall();
      arready_r <= !stall();
    end
  end

  // the block offers nothing in reset, from its first cycle
  always @(posedge i_clk) begin
    if (!i_rst_n && (i_axi_arvalid || i_axi_awvalid || i_axi_wvalid || i_axi_rready ||
                     i_axi_bready)) begin
      violation("valid or ready from the block in reset");
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_arvalid && !o_axi_arready |=> i_axi_arvalid && $stable(
      {i_axi_arid, i_axi_araddr, i_axi_arlen}
  ))
  else violation("AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_awvalid && !o_axi_awready |=> i_axi_awvalid && $stable(
      {i_axi_awaddr, i_axi_awlen}
  ))
  else violation("AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_wvalid && !o_axi_wready |=> i_axi_wvalid && $stable(
      {i_axi_wdata, i_axi_wstrb, i_axi_wlast}
  ))
  else violation("W changed before WREADY");

endmodule
