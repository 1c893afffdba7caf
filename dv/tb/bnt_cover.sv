module bnt_cover
  import bnt_tb_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic  [APB_ADDR_W-1:0] i_paddr,
    input logic  [APB_DATA_W-1:0] i_pwdata,
    input logic  [APB_DATA_W-1:0] i_prdata,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input id_t                    i_axi_awid,
    input addr_t                  i_axi_awaddr,
    input len_t                   i_axi_awlen,
    input logic                   i_axi_awvalid,
    input logic                   i_axi_awready,
    input beat_t                  i_axi_wdata,
    input strb_t                  i_axi_wstrb,
    input logic                   i_axi_wlast,
    input logic                   i_axi_wvalid,
    input logic                   i_axi_wready,
    input id_t                    i_axi_bid,
    input resp_t                  i_axi_bresp,
    input logic                   i_axi_bvalid,
    input logic                   i_axi_bready,
    input id_t                    i_axi_arid,
    input addr_t                  i_axi_araddr,
    input logic                   i_axi_arvalid,
    input logic                   i_axi_arready,
    input id_t                    i_axi_rid,
    input beat_t                  i_axi_rdata,
    input resp_t                  i_axi_rresp,
    input logic                   i_axi_rlast,
    input logic                   i_axi_rvalid,
    input logic                   i_axi_rready,
    input logic                   i_irq
);

  // register offsets and fields
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_QERR_INFO = 12'h050;
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_ABORT = 1;
  localparam int STATUS_JOBS_LSB = 4;
  localparam int STATUS_JOBS_W = 3;

  // descriptor and status word fields
  localparam int OPCODE_LSB = 0;
  localparam int COSET_BIT = 2;
  localparam int LAYOUT_BIT = 3;
  localparam int LOG_N_LSB = 4;
  localparam int LOG_N_W = 5;
  localparam int CODE_W = 4;
  localparam int CHANNEL_BIT = 4;
  localparam int RESP_LSB = 5;
  localparam int STATUS_WORD_LSB = 32;

  localparam int OPCODES = 4;
  localparam int OP_POINTWISE = 2;
  localparam int CODE_DONE = 1;
  localparam int CODE_AXI_ERROR = 4;
  localparam int CODES = 7;

  typedef struct {
    addr_t addr;
    len_t  len;
    id_t   id;
  } aw_entry_t;

  typedef struct {
    bit          status;
    logic [31:0] word;
  } w_burst_t;

  typedef struct {
    id_t         id;
    addr_t       addr;
    bit          status;
    logic [31:0] word;
  } b_entry_t;

  typedef struct {
    id_t id;
    bit  started;
  } ar_entry_t;

  // hit counters
  int unsigned job_kind[OPCODES-1][2][2] = '{default: 0};
  int unsigned opcode_fetched[OPCODES] = '{default: 0};
  int unsigned outcome[CODES] = '{default: 0};
  int unsigned size_two = 0;
  int unsigned size_onchip = 0;
  int unsigned axi_error_status[2][2] = '{default: 0};
  int unsigned bus_error_read_data = 0;
  int unsigned bus_error_read_desc = 0;
  int unsigned bus_error_write_data = 0;
  int unsigned bus_error_write_status = 0;
  int unsigned queue_error_fetch = 0;
  int unsigned queue_error_status = 0;
  int unsigned read_reorder = 0;
  int unsigned read_interleave = 0;
  int unsigned stall_rready = 0;
  int unsigned stall_wready = 0;
  int unsigned stall_arready = 0;
  int unsigned stall_awready = 0;
  int unsigned stall_bready = 0;
  int unsigned jobs_three = 0;
  int unsigned irq_set = 0;
  int unsigned irq_cleared = 0;
  int unsigned abort_in_flight = 0;
  int unsigned disable_in_flight = 0;
  int unsigned reset_mid_traffic = 0;
  int unsigned reset_first_access = 0;
  int unsigned apb_slverr = 0;
  int unsigned ring_wrap = 0;
  int unsigned reads_outstanding_max = 0;

  // bin names
  string opcode_names[OPCODES] = '{"forward", "inverse", "pointwise", "reserved"};
  string layout_names[2] = '{"natural", "reversed"};
  string coset_names[2] = '{"plain", "coset"};
  string code_names[CODES] = '{
      "zero",
      "done",
      "bad_root",
      "non_canonical",
      "axi_error",
      "aborted",
      "bad_desc"
  };

  // observed bus state
  logic [31:0] ctrl_by_addr[addr_t];
  addr_t fetch_addrs[$];
  ar_entry_t reads[$];
  aw_entry_t write_addrs[$];
  w_burst_t write_bursts[$];
  b_entry_t write_resps[$];
  bit w_in_burst = 1'b0;
  w_burst_t w_current;
  bit desc_in_burst = 1'b0;
  addr_t last_fetch = '0;
  bit last_fetch_valid = 1'b0;
  logic [STATUS_JOBS_W-1:0] last_jobs = '0;
  logic irq_q = 1'b0;
  logic rst_n_q = 1'b0;
  bit after_reset = 1'b0;
  int unsigned resets_released = 0;

  wire apb_done = i_rst_n && i_psel && i_penable && i_pready;
  wire ar_hs = i_axi_arvalid && i_axi_arready;
  wire r_hs = i_axi_rvalid && i_axi_rready;
  wire aw_hs = i_axi_awvalid && i_axi_awready;
  wire w_hs = i_axi_wvalid && i_axi_wready;
  wire b_hs = i_axi_bvalid && i_axi_bready;

  function automatic void forget_traffic();
    fetch_addrs.delete();
    reads.delete();
    write_addrs.delete();
    write_bursts.delete();
    write_resps.delete();
    w_in_burst = 1'b0;
    desc_in_burst = 1'b0;
    last_fetch_valid = 1'b0;
    last_jobs = '0;
  endfunction

  // status words, counted once the write has its OKAY response
  function automatic void count_status(addr_t addr, logic [31:0] word);
    logic [31:0] ctrl = ctrl_by_addr.exists(addr) ? ctrl_by_addr[addr] : '0;
    int opcode = int'(ctrl[OPCODE_LSB+:2]);
    int log_n = int'(ctrl[LOG_N_LSB+:LOG_N_W]);
    int code = int'(word[CODE_W-1:0]);

    if (code < CODES) outcome[code]++;
    if (code == CODE_AXI_ERROR && word[RESP_LSB+1])
      axi_error_status[word[CHANNEL_BIT]][word[RESP_LSB]]++;
    if (code != CODE_DONE || !ctrl_by_addr.exists(addr) || opcode >= OPCODES - 1) return;

    job_kind[opcode][ctrl[LAYOUT_BIT]][ctrl[COSET_BIT]]++;
    if (opcode != OP_POINTWISE && log_n == 1) size_two++;
    if (opcode != OP_POINTWISE && log_n == int'(LOG_ONCHIP)) size_onchip++;
  endfunction

  // pair write bursts with their addresses in issue order
  function automatic void match_writes();
    while (write_addrs.size() > 0 && write_bursts.size() > 0) begin
      aw_entry_t address = write_addrs.pop_front();
      w_burst_t  burst = write_bursts.pop_front();
      write_resps.push_back('{id: address.id, addr: address.addr, status: burst.status,
                            word: burst.word});
    end
  endfunction

  function automatic void retire_write(id_t id, resp_t resp);
    foreach (write_resps[i]) begin
      if (write_resps[i].id == id) begin
        b_entry_t entry = write_resps[i];
        write_resps.delete(i);
        if (resp == AXI_RESP_OKAY) begin
          if (entry.status) count_status(entry.addr, entry.word);
        end else if (entry.status) bus_error_write_status++;
        else bus_error_write_data++;
        return;
      end
    end
  endfunction

  // the oldest burst of the ID takes the beat
  function automatic void take_read_beat(id_t id, logic last);
    foreach (reads[i]) begin
      if (reads[i].id == id) begin
        if (!reads[i].started && reads[0].id != id) read_reorder++;
        foreach (reads[k]) begin
          if (k != i && reads[k].started) begin
            read_interleave++;
            break;
          end
        end
        if (last) reads.delete(i);
        else reads[i].started = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void take_descriptor_beat();
    if (!desc_in_burst && fetch_addrs.size() > 0) begin
      addr_t addr = fetch_addrs.pop_front();
      ctrl_by_addr[addr] = i_axi_rdata[31:0];
      if (i_axi_rresp == AXI_RESP_OKAY) opcode_fetched[i_axi_rdata[OPCODE_LSB+:2]]++;
    end
    desc_in_burst = !i_axi_rlast;
  endfunction

  function automatic void watch_apb();
    if (!apb_done) return;
    if (i_pslverr) apb_slverr++;
    if (after_reset) reset_first_access++;

    if (!i_pwrite && i_paddr == REG_STATUS) begin
      last_jobs = i_prdata[STATUS_JOBS_LSB+:STATUS_JOBS_W];
      if (last_jobs == 3'd3) jobs_three++;
    end
    if (!i_pwrite && i_paddr == REG_QERR_INFO && i_prdata[0] && i_prdata[2]) queue_error_status++;

    if (i_pwrite && i_paddr == REG_CTRL) begin
      if (i_pwdata[CTRL_ABORT] && last_jobs != '0) abort_in_flight++;
      if (!i_pwdata[CTRL_ABORT] && !i_pwdata[CTRL_ENABLE] && last_jobs != '0) disable_in_flight++;
    end
    if (i_pwrite && (i_paddr == REG_RING_SIZE || i_paddr == REG_RING_BASE_LO))
      last_fetch_valid = 1'b0;
  endfunction

  always @(posedge i_clk) begin
    rst_n_q <= i_rst_n;
    irq_q   <= i_irq;

    if (!i_rst_n) begin
      if (rst_n_q && (reads.size() > 0 || write_addrs.size() > 0 || write_resps.size() > 0))
        reset_mid_traffic++;
      forget_traffic();
      after_reset = 1'b0;
    end else begin
      // an access set up in the first cycle after a reset other than the first one
      if (!rst_n_q) begin
        resets_released++;
        after_reset = resets_released > 1 && i_psel && !i_penable;
      end
      watch_apb();
      if (apb_done) after_reset = 1'b0;

      if (i_irq && !irq_q) irq_set++;
      if (!i_irq && irq_q && rst_n_q) irq_cleared++;

      // handshake stalls
      if (i_axi_rvalid && !i_axi_rready) stall_rready++;
      if (i_axi_wvalid && !i_axi_wready) stall_wready++;
      if (i_axi_arvalid && !i_axi_arready) stall_arready++;
      if (i_axi_awvalid && !i_axi_awready) stall_awready++;
      if (i_axi_bvalid && !i_axi_bready) stall_bready++;

      // reads
      if (r_hs) begin
        if (i_axi_rid == DESC_FETCH_ID) begin
          if (i_axi_rresp != AXI_RESP_OKAY) begin
            bus_error_read_desc++;
            queue_error_fetch++;
          end
          take_descriptor_beat();
        end else if (i_axi_rresp != AXI_RESP_OKAY) bus_error_read_data++;
        take_read_beat(i_axi_rid, i_axi_rlast);
      end
      if (ar_hs) begin
        reads.push_back('{id: i_axi_arid, started: 1'b0});
        if (reads.size() > reads_outstanding_max) reads_outstanding_max = reads.size();
        if (i_axi_arid == DESC_FETCH_ID) begin
          fetch_addrs.push_back(i_axi_araddr);
          if (last_fetch_valid && i_axi_araddr < last_fetch) ring_wrap++;
          last_fetch = i_axi_araddr;
          last_fetch_valid = 1'b1;
        end
      end

      // writes
      if (b_hs) retire_write(i_axi_bid, i_axi_bresp);
      if (aw_hs) write_addrs.push_back('{addr: i_axi_awaddr, len: i_axi_awlen, id: i_axi_awid});
      if (w_hs) begin
        if (!w_in_burst) begin
          w_current.status = i_axi_wstrb == STRB_STATUS;
          w_current.word   = i_axi_wdata[STATUS_WORD_LSB+:32];
        end
        w_in_burst = !i_axi_wlast;
        if (i_axi_wlast) write_bursts.push_back(w_current);
      end
      match_writes();
    end
  end

  function automatic void print_bin(string point, string bin, int unsigned count);
    $display("cover %s %s %0d", point, bin, count);
  endfunction

  final begin
    for (int op = 0; op < OPCODES - 1; op++) begin
      for (int layout = 0; layout < 2; layout++) begin
        for (int coset = 0; coset < 2; coset++) begin
          print_bin("job_kind", {
                    opcode_names[op], "_", layout_names[layout], "_", coset_names[coset]},
                    job_kind[op][layout][coset]);
        end
      end
    end
    for (int op = 0; op < OPCODES; op++) print_bin("opcode", opcode_names[op], opcode_fetched[op]);
    for (int code = 1; code < CODES; code++) print_bin("outcome", code_names[code], outcome[code]);
    print_bin("size", "two", size_two);
    print_bin("size", "onchip", size_onchip);
    print_bin("axi_error", "read_slverr", axi_error_status[0][0]);
    print_bin("axi_error", "read_decerr", axi_error_status[0][1]);
    print_bin("axi_error", "write_slverr", axi_error_status[1][0]);
    print_bin("axi_error", "write_decerr", axi_error_status[1][1]);
    print_bin("bus_error", "read_data", bus_error_read_data);
    print_bin("bus_error", "read_descriptor", bus_error_read_desc);
    print_bin("bus_error", "write_data", bus_error_write_data);
    print_bin("bus_error", "write_status", bus_error_write_status);
    print_bin("queue_error", "fetch", queue_error_fetch);
    print_bin("queue_error", "status_write", queue_error_status);
    print_bin("read_order", "reorder", read_reorder);
    print_bin("read_order", "interleave", read_interleave);
    print_bin("stall", "rready", stall_rready);
    print_bin("stall", "wready", stall_wready);
    print_bin("stall", "arready", stall_arready);
    print_bin("stall", "awready", stall_awready);
    print_bin("jobs_in_flight", "three", jobs_three);
    print_bin("irq", "set", irq_set);
    print_bin("irq", "cleared", irq_cleared);
    print_bin("abort", "in_flight", abort_in_flight);
    print_bin("disable", "in_flight", disable_in_flight);
    print_bin("reset", "mid_traffic", reset_mid_traffic);
    print_bin("reset", "first_cycle_access", reset_first_access);
    print_bin("apb", "slverr", apb_slverr);
    print_bin("ring", "wrap", ring_wrap);
    $display("cover_info reads_outstanding_max %0d", reads_outstanding_max);
    $display("cover_info bready_low_cycles %0d", stall_bready);
  end

endmodule

bind bnt_top bnt_cover #(
    .LOG_ONCHIP(LOG_ONCHIP)
) u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_prdata(o_prdata),
    .i_pready(o_pready),
    .i_pslverr(o_pslverr),
    .i_axi_awid(o_axi_awid),
    .i_axi_awaddr(o_axi_awaddr),
    .i_axi_awlen(o_axi_awlen),
    .i_axi_awvalid(o_axi_awvalid),
    .i_axi_awready(i_axi_awready),
    .i_axi_wdata(o_axi_wdata),
    .i_axi_wstrb(o_axi_wstrb),
    .i_axi_wlast(o_axi_wlast),
    .i_axi_wvalid(o_axi_wvalid),
    .i_axi_wready(i_axi_wready),
    .i_axi_bid(i_axi_bid),
    .i_axi_bresp(i_axi_bresp),
    .i_axi_bvalid(i_axi_bvalid),
    .i_axi_bready(o_axi_bready),
    .i_axi_arid(o_axi_arid),
    .i_axi_araddr(o_axi_araddr),
    .i_axi_arvalid(o_axi_arvalid),
    .i_axi_arready(i_axi_arready),
    .i_axi_rid(i_axi_rid),
    .i_axi_rdata(i_axi_rdata),
    .i_axi_rresp(i_axi_rresp),
    .i_axi_rlast(i_axi_rlast),
    .i_axi_rvalid(i_axi_rvalid),
    .i_axi_rready(o_axi_rready),
    .i_irq(o_irq)
);
