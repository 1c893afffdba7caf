module bnt_msm_dma
  import bnt_pkg::*;
  import bnt_dma_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = MSM_MAX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    input  logic                  i_desc_valid,
    output logic                  o_desc_ready,
    input  logic [AXI_ADDR_W-1:0] i_desc_addr,
    output logic                  o_desc_rvalid,
    output logic [AXI_DATA_W-1:0] o_desc_data,
    output logic [           1:0] o_desc_resp,

    input  logic        i_chunk_valid,
    output logic        o_chunk_ready,
    input  chunk_req_t  i_chunk,
    output logic        o_beat_valid,
    output chunk_beat_t o_beat,

    input  logic                  i_result_valid,
    output logic                  o_result_ready,
    input  logic [AXI_ADDR_W-1:0] i_result_addr,
    input  logic [ 3*FIELD_W-1:0] i_result,
    output logic                  o_result_done,
    output logic [           1:0] o_result_resp,

    input  logic                  i_status_valid,
    output logic                  o_status_ready,
    input  logic [AXI_ADDR_W-1:0] i_status_addr,
    input  logic [AXI_DATA_W-1:0] i_status_data,
    output logic                  o_status_done,
    output logic [           1:0] o_status_resp,

    output logic       o_error_valid,
    output axi_error_t o_error,
    output logic       o_reads_idle,
    output logic       o_writes_idle
);

  localparam int unsigned DATA_IDS = MSM_DATA_IDS;
  // id state is indexed by the full id, and the entry of the descriptor id is never written
  localparam int unsigned ID_ENTRIES = 1 << AXI_ID_W;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned REQ_BEATS_W = CHUNK_BEAT_W + 1;
  localparam int unsigned PAGE_NUM_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned OUTSTANDING_W = AXI_ID_W + 1;

  // state of one data id, from its address phase to its last beat
  typedef struct packed {
    logic [CHUNK_SLOT_W-1:0] slot;
    chunk_kind_e             kind;
    logic [AXI_ADDR_W-1:0]   addr;
  } burst_t;

  // Ports open one cycle after reset. The bus valids and readies are also gated by the reset
  // itself, so that they are low from its first cycle, before the registers have cleared.
  logic active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) active_r <= 1'b0;
    else active_r <= 1'b1;
  end

  // chunk request being split at 4 KiB
  logic creq_valid_r;
  chunk_req_t creq_r;
  logic [PAGE_NUM_W-1:0] creq_next_page_r;
  logic [CHUNK_BEAT_W-1:0] creq_offset_r;
  logic [PAGE_BEAT_W:0] to_page;
  logic burst_last;
  logic [REQ_BEATS_W-1:0] burst_length;
  logic accept_chunk;

  assign o_chunk_ready = active_r && !creq_valid_r;
  assign accept_chunk = i_chunk_valid && o_chunk_ready;

  assign to_page = (PAGE_BEAT_W + 1)'(PAGE_BEATS) -
      (PAGE_BEAT_W + 1)'(creq_r.addr[PAGE_SHIFT-1:BEAT_SHIFT]);
  assign burst_last = (PAGE_BEAT_W + 1)'(creq_r.beats) <= to_page;
  assign burst_length = burst_last ? creq_r.beats : REQ_BEATS_W'(to_page);

  // id pool, lowest free id first
  logic [DATA_IDS-1:0] id_free_r;
  logic [AXI_ID_W-1:0] free_id;
  logic free_any;

  always_comb begin
    free_id  = '0;
    free_any = 1'b0;
    for (int id = DATA_IDS - 1; id >= 0; id--) begin
      if (id_free_r[id]) begin
        free_id  = AXI_ID_W'(id);
        free_any = 1'b1;
      end
    end
  end

  // read address, descriptor fetches ahead of data
  logic ar_valid_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0] ar_len_r;
  logic ar_free;
  logic desc_busy_r;
  logic load_desc;
  logic load_data;

  assign ar_free = !ar_valid_r || i_axi_arready;
  assign o_desc_ready = active_r && !ar_valid_r && !desc_busy_r;
  assign load_desc = i_desc_valid && o_desc_ready;
  assign load_data = creq_valid_r && free_any && ar_free && !(i_desc_valid && !desc_busy_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r   <= 1'b0;
      creq_valid_r <= 1'b0;
    end else begin
      if (load_desc || load_data) ar_valid_r <= 1'b1;
      else if (i_axi_arready) ar_valid_r <= 1'b0;

      if (accept_chunk) creq_valid_r <= 1'b1;
      else if (load_data && burst_last) creq_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_desc) begin
      ar_id_r   <= MSM_DESC_ID;
      ar_addr_r <= i_desc_addr;
      ar_len_r  <= '0;
    end else if (load_data) begin
      ar_id_r   <= free_id;
      ar_addr_r <= creq_r.addr;
      ar_len_r  <= 8'(burst_length - 1'b1);
    end

    if (accept_chunk) begin
      creq_r           <= i_chunk;
      creq_next_page_r <= i_chunk.addr[AXI_ADDR_W-1:PAGE_SHIFT] + 1'b1;
      creq_offset_r    <= '0;
    end else if (load_data && !burst_last) begin
      creq_r.addr   <= {creq_next_page_r, PAGE_SHIFT'(0)};
      creq_r.beats  <= creq_r.beats - burst_length;
      creq_offset_r <= creq_offset_r + CHUNK_BEAT_W'(burst_length);
    end
  end

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = BEAT_SIZE;
  assign o_axi_arburst = AXI_BURST_INCR;

  // read data, registered once, then placed by the state of its id
  logic rready_r;
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic [1:0] r_resp_r;
  logic r_last_r;
  logic r_desc;
  logic r_data;
  logic [ID_ENTRIES-1:0][CHUNK_BEAT_W-1:0] burst_beat_r;
  burst_t [ID_ENTRIES-1:0] burst_r;
  burst_t r_burst;

  assign o_axi_rready = rready_r && i_rst_n;
  assign r_desc = r_valid_r && r_id_r == MSM_DESC_ID;
  assign r_data = r_valid_r && r_id_r != MSM_DESC_ID;
  assign r_burst = burst_r[r_id_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= 1'b1;
      r_valid_r <= i_axi_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && rready_r) begin
      r_id_r   <= i_axi_rid;
      r_data_r <= i_axi_rdata;
      r_resp_r <= i_axi_rresp;
      r_last_r <= i_axi_rlast;
    end
  end

  // id state, the start address and the offset of the next beat in its request
  always_ff @(posedge i_clk) begin
    if (load_data) begin
      burst_r[free_id] <= '{slot: creq_r.slot, kind: creq_r.kind, addr: creq_r.addr};
      burst_beat_r[free_id] <= creq_offset_r;
    end
    if (r_data) burst_beat_r[r_id_r] <= burst_beat_r[r_id_r] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_free_r   <= '1;
      desc_busy_r <= 1'b0;
    end else begin
      if (load_data) id_free_r[free_id] <= 1'b0;
      if (r_data && r_last_r) id_free_r[r_id_r] <= 1'b1;

      if (load_desc) desc_busy_r <= 1'b1;
      else if (r_desc) desc_busy_r <= 1'b0;
    end
  end

  // beats to the loader, errors to the controller
  logic beat_valid_r;
  chunk_beat_t beat_r;
  logic error_valid_r;
  axi_error_t error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r  <= 1'b0;
      error_valid_r <= 1'b0;
    end else begin
      beat_valid_r  <= r_data;
      error_valid_r <= r_data && r_resp_r != AXI_RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_data) begin
      beat_r <= '{
          slot: r_burst.slot,
          kind: r_burst.kind,
          beat: burst_beat_r[r_id_r],
          error: r_resp_r != AXI_RESP_OKAY,
          data: r_data_r
      };
      error_r <= '{write: 1'b0, resp: r_resp_r, addr: r_burst.addr};
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_error_valid = error_valid_r;
  assign o_error = error_r;
  assign o_desc_rvalid = r_desc;
  assign o_desc_data = r_data_r;
  assign o_desc_resp = r_resp_r;
  assign o_reads_idle = !creq_valid_r && &id_free_r && !(ar_valid_r && ar_id_r != MSM_DESC_ID) &&
      !r_data && !beat_valid_r;

  // writes, one burst at a time: the result in three beats or the status in one
  logic wr_busy_r;
  logic wr_status_r;
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [7:0] aw_len_r;
  logic w_valid_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic w_last_r;
  logic [2*FIELD_W-1:0] result_rest_r;
  logic [1:0] w_beat_r;
  logic bready_r;
  logic accept_result;
  logic accept_status;
  logic w_hs;
  logic b_hs;
  logic result_done_r;
  logic status_done_r;
  logic [1:0] b_resp_r;

  assign o_result_ready = active_r && !wr_busy_r;
  assign o_status_ready = active_r && !wr_busy_r && !i_result_valid;
  assign accept_result = i_result_valid && o_result_ready;
  assign accept_status = i_status_valid && o_status_ready;
  assign w_hs = w_valid_r && i_axi_wready;
  assign b_hs = i_axi_bvalid && bready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r     <= 1'b0;
      aw_valid_r    <= 1'b0;
      w_valid_r     <= 1'b0;
      bready_r      <= 1'b0;
      result_done_r <= 1'b0;
      status_done_r <= 1'b0;
    end else begin
      bready_r      <= 1'b1;
      result_done_r <= b_hs && wr_busy_r && !wr_status_r;
      status_done_r <= b_hs && wr_busy_r && wr_status_r;

      if (accept_result || accept_status) wr_busy_r <= 1'b1;
      else if (b_hs) wr_busy_r <= 1'b0;

      if (accept_result || accept_status) aw_valid_r <= 1'b1;
      else if (i_axi_awready) aw_valid_r <= 1'b0;

      if (accept_result || accept_status) w_valid_r <= 1'b1;
      else if (w_hs && w_last_r) w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_result) begin
      wr_status_r   <= 1'b0;
      aw_addr_r     <= i_result_addr;
      aw_len_r      <= 8'(RESULT_BEATS - 1);
      w_data_r      <= AXI_DATA_W'(i_result[FIELD_W-1:0]);
      w_strb_r      <= '1;
      w_last_r      <= 1'b0;
      w_beat_r      <= '0;
      result_rest_r <= i_result[3*FIELD_W-1:FIELD_W];
    end else if (accept_status) begin
      wr_status_r <= 1'b1;
      aw_addr_r   <= i_status_addr;
      aw_len_r    <= '0;
      w_data_r    <= i_status_data;
      w_strb_r    <= MSM_STATUS_STRB;
      w_last_r    <= 1'b1;
    end else if (w_hs && !w_last_r) begin
      w_data_r      <= AXI_DATA_W'(result_rest_r[FIELD_W-1:0]);
      w_last_r      <= w_beat_r == 2'(RESULT_BEATS - 2);
      w_beat_r      <= w_beat_r + 1'b1;
      result_rest_r <= result_rest_r >> FIELD_W;
    end

    if (b_hs) b_resp_r <= i_axi_bresp;
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awlen = aw_len_r;
  assign o_axi_awsize = BEAT_SIZE;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = w_strb_r;
  assign o_axi_wlast = w_last_r;
  assign o_axi_bready = bready_r && i_rst_n;
  assign o_result_done = result_done_r;
  assign o_status_done = status_done_r;
  assign o_result_resp = b_resp_r;
  assign o_status_resp = b_resp_r;
  assign o_writes_idle = !wr_busy_r;

`ifndef SYNTHESIS
  // bursts in flight, counted apart from the pool
  logic [OUTSTANDING_W-1:0] data_bursts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) data_bursts_r <= '0;
    else
      data_bursts_r <= data_bursts_r + OUTSTANDING_W'(load_data) -
        OUTSTANDING_W'(r_data && r_last_r);
  end

  a_pool_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) OUTSTANDING_W'($countones(
      ~id_free_r
  )) == data_bursts_r);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_data |-> id_free_r[free_id]);

  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_bursts_r + OUTSTANDING_W'(desc_busy_r) <= OUTSTANDING_W'(ID_ENTRIES));

  a_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid && o_axi_rready |->
      (i_axi_rid == MSM_DESC_ID) ? desc_busy_r : !id_free_r[i_axi_rid]);

  // the loader has room for every requested beat
  a_rready_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> o_axi_rready);

  a_desc_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_desc |-> r_last_r);

  a_beat_in_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_data |-> burst_beat_r[r_id_r] < CHUNK_BEAT_W'(CHUNK_POINT_BEATS - 1) || r_last_r);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));

  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_araddr[BEAT_SHIFT-1:0] == '0 &&
      o_axi_arlen < 8'(MSM_MAX_BURST_BEATS) &&
      {1'b0, o_axi_araddr[PAGE_SHIFT-1:BEAT_SHIFT]} + (PAGE_BEAT_W + 1)'(o_axi_arlen) <
      (PAGE_BEAT_W + 1)'(PAGE_BEATS) && (o_axi_arid != MSM_DESC_ID || o_axi_arlen == '0));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awlen}
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_hs |-> wr_busy_r && !aw_valid_r && !w_valid_r && i_axi_bid == '0);

  a_chunk_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_chunk |-> i_chunk.beats != '0 &&
      i_chunk.beats <= REQ_BEATS_W'(CHUNK_POINT_BEATS) && i_chunk.addr[BEAT_SHIFT-1:0] == '0);

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_chunk_valid && !o_chunk_ready |=> i_chunk_valid && $stable(
      i_chunk
  ));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !o_result_ready |=> i_result_valid && $stable(
      {i_result_addr, i_result}
  ));

  a_status_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_valid && !o_status_ready |=> i_status_valid && $stable(
      {i_status_addr, i_status_data}
  ));
`endif

endmodule
