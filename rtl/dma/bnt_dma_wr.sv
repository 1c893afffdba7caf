module bnt_dma_wr
  import bnt_pkg::*;
  import bnt_dma_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W    = 256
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

    input  logic      i_st_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  dma_req_t  i_st,
    // verilator lint_on UNUSEDSIGNAL
    output logic      o_st_ready,
    output logic      o_st_read_done,
    output logic      o_st_done_valid,
    output dma_done_t o_st_done,

    output logic                o_err_valid,
    output logic [JOB_ID_W-1:0] o_err_slot,
    input  logic                i_err_first,

    output logic                       o_sp_rd_valid,
    output logic                       o_sp_rd_buf,
    output logic [1:0][LOG_ONCHIP-1:0] o_sp_rd_addr,
    input  logic [1:0][   FIELD_W-1:0] i_sp_rd_data,

    input  logic                  i_swr_valid,
    input  logic [AXI_ADDR_W-1:0] i_swr_addr,
    input  logic [          95:0] i_swr_data,
    output logic                  o_swr_ready,
    output logic                  o_swr_done_valid,
    output logic [           1:0] o_swr_done_resp
);

  localparam logic [AXI_ID_W-1:0] DATA_ID = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] STATUS_ID = AXI_ID_W'(1);
  localparam int unsigned BEAT_W = LOG_ONCHIP;
  localparam int unsigned BEAT_ELEMS = ELEMS_PER_BEAT;
  localparam int unsigned QUEUE_DEPTH = 4;
  // Write responses are tracked for 32 bursts, so four-beat tile bursts keep W busy while
  // the B latency stays below about 120 cycles.
  localparam int unsigned BURSTS = 32;
  // At most three stores are open (accepted, done not yet reported), because the store counter
  // of the four-step controller counts to three.
  localparam int unsigned OPEN = 3;
  localparam int unsigned OPEN_W = $clog2(OPEN + 1);
  localparam int unsigned TAGS = 4;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned STATUS_LSB = 32;
  localparam logic [AXI_STRB_W-1:0] STATUS_STRB = AXI_STRB_W'(16'hfff0);

  typedef struct packed {
    logic       status;
    logic       skip;
    logic [3:0] last_beat;
  } wburst_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [BEAT_W-1:0] beat;
  } burst_t;

  // store fields kept for the done
  typedef struct packed {
    logic [JOB_ID_W-1:0]   slot;
    logic [AXI_ADDR_W-1:0] base;
    logic [ADDR_HI_W-1:0]  hi_next;
    logic                  tile;
    logic [LOG_N_W-1:0]    shift;
  } request_t;

  // store request
  logic store_active_r;
  logic [TAG_W-1:0] store_tag_r;
  logic store_tile_r;
  logic [BURST_BEATS_W-1:0] store_row_beats_r;
  logic [LOG_N_W-1:0] store_pitch_r;
  logic accept_store;
  logic front_free;

  // open stores
  request_t [TAGS-1:0] request_r;
  logic [TAG_W-1:0] accept_tag_r;
  logic [TAG_W-1:0] read_tag_r;
  logic [TAG_W-1:0] head_tag_r;
  logic [OPEN_W-1:0] open_r;
  logic [TAGS-1:0] gen_end_r;
  logic [TAGS-1:0] read_end_r;
  logic [TAGS-1:0] err_r;
  logic [TAGS-1:0][1:0] err_resp_r;
  logic [TAGS-1:0][BEAT_W-1:0] err_beat_r;
  logic [TAGS-1:0] first_r;
  logic store_err;
  request_t head;
  logic head_ready;

  // burst generator
  burst_pos_t gen_pos_r;
  logic [BEAT_W-1:0] gen_beat_r;
  logic [BEAT_W-1:0] gen_left_r;
  logic gen_done_r;
  logic [BURST_BEATS_W-1:0] gen_len;
  logic gen_last;
  logic gen_burst;
  logic gen_write;
  logic gen_skip;

  // write address buffer
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } aw_t;

  aw_t aw_in;
  aw_t aw_head;
  logic aw_push;
  logic aw_empty;
  logic aw_full;
  logic aw_free;

  // status write
  logic status_busy_r;
  logic [95:0] status_data_r;
  logic issue_status;
  logic status_done_r;
  logic [1:0] status_resp_r;

  // scratchpad reads
  logic read_all;
  logic read_done;
  logic skid_pop;
  logic [BEAT_ELEMS*FIELD_W-1:0] skid_data;
  logic skid_empty;

  // write data bursts in address order
  wburst_t queue_in;
  wburst_t queue_head;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;
  logic [3:0] w_beat_r;
  logic w_fire;
  logic w_beat_end;
  logic [AXI_DATA_W-1:0] data_beat;

  // write responses
  logic bready_r;
  logic b_data;
  logic b_status;
  burst_t burst_in;
  burst_t burst_head;
  logic burst_empty;
  logic burst_full;

  // done events
  logic finish_valid_r;
  logic [JOB_ID_W-1:0] finish_slot_r;
  logic [AXI_ADDR_W-1:0] finish_base_r;
  logic [ADDR_HI_W-1:0] finish_hi_next_r;
  logic [TAG_W-1:0] finish_tag_r;
  logic finish_err_r;
  logic finish_first_r;
  logic [1:0] finish_resp_r;
  logic [ADDR_LO_W-1:0] finish_offset_r;
  logic done_valid_r;
  dma_done_t done_r;

  // first error response of a store, to the job's error order
  logic b_err_valid_r;
  logic [TAG_W-1:0] b_err_tag_r;
  logic err_valid_r;
  logic [TAG_W-1:0] err_tag_r;
  logic [JOB_ID_W-1:0] err_slot_r;
  logic err_first;

  // store request

  // The next store is taken once the current one has issued every burst and reported its
  // scratchpad reads done, while its write responses may still be due. Clients pick their next
  // store from buffer state that the read-done event updates, so it must come first.
  assign front_free   = gen_done_r && read_all && (read_end_r[store_tag_r] || read_done);
  assign o_st_ready   = (open_r != OPEN_W'(OPEN)) && (!store_active_r || front_free);
  assign accept_store = i_st_valid && o_st_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_active_r    <= 1'b0;
      store_tag_r       <= '0;
      store_tile_r      <= 1'b0;
      store_row_beats_r <= '0;
      store_pitch_r     <= '0;
    end else if (accept_store) begin
      store_active_r    <= 1'b1;
      store_tag_r       <= accept_tag_r;
      store_tile_r      <= i_st.tile;
      store_row_beats_r <= row_beats(i_st.tile_shrink);
      store_pitch_r     <= i_st.log_pitch;
    end else if (front_free) begin
      store_active_r <= 1'b0;
    end
  end

  // open stores, by tag in request order

  always_ff @(posedge i_clk) begin
    if (accept_store) begin
      request_r[accept_tag_r] <= '{
          slot: i_st.slot,
          base: i_st.addr,
          hi_next: i_st.addr[AXI_ADDR_W-1:ADDR_LO_W] + 1'b1,
          tile: i_st.tile,
          shift: row_shift(i_st.log_pitch, i_st.tile_shrink)
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_tag_r <= '0;
      read_tag_r   <= '0;
      head_tag_r   <= '0;
      open_r       <= '0;
      gen_end_r    <= '0;
      read_end_r   <= '0;
    end else begin
      if (accept_store) begin
        accept_tag_r <= accept_tag_r + 1'b1;
        gen_end_r[accept_tag_r] <= 1'b0;
        read_end_r[accept_tag_r] <= 1'b0;
      end
      if ((gen_write || gen_skip) && gen_last) gen_end_r[store_tag_r] <= 1'b1;
      if (read_done) begin
        read_tag_r <= read_tag_r + 1'b1;
        read_end_r[read_tag_r] <= 1'b1;
      end
      if (head_ready) head_tag_r <= head_tag_r + 1'b1;
      open_r <= open_r + OPEN_W'(accept_store) - OPEN_W'(done_valid_r);
    end
  end

  // burst generator

  assign gen_len = store_tile_r ? store_row_beats_r : burst_beats(
      gen_pos_r.beat, (INDEX_W + 1)'(gen_left_r)
  );
  assign gen_last = (BEAT_W'(gen_len) == gen_left_r);

  // After a write error the remaining bursts still pass through the queue as skipped bursts,
  // so their scratchpad data is drained without a write address.
  assign aw_free = !aw_full;
  assign issue_status = i_swr_valid && !status_busy_r && aw_free && !queue_full;
  assign store_err = err_r[store_tag_r];
  assign gen_burst = store_active_r && !gen_done_r && !issue_status && !queue_full;
  assign gen_write = gen_burst && !store_err && aw_free && !burst_full;
  assign gen_skip = gen_burst && store_err;
  assign o_swr_ready = issue_status;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_pos_r  <= '0;
      gen_beat_r <= '0;
      gen_left_r <= '0;
      gen_done_r <= 1'b0;
    end else if (accept_store) begin
      gen_pos_r  <= pos_start(i_st.addr[AXI_ADDR_W-1:BEAT_SHIFT], i_st.tile, i_st.log_pitch);
      gen_beat_r <= '0;
      gen_left_r <= BEAT_W'(vector_beats(i_st.log_n));
      gen_done_r <= 1'b0;
    end else if (gen_write || gen_skip) begin
      gen_pos_r  <= pos_advance(gen_pos_r, store_tile_r, store_pitch_r, gen_len);
      gen_beat_r <= gen_beat_r + BEAT_W'(gen_len);
      gen_left_r <= gen_left_r - BEAT_W'(gen_len);
      if (gen_last) gen_done_r <= 1'b1;
    end
  end

  // write address channel

  // A two-entry buffer takes the bursts, so AWREADY reaches only its pop and not the
  // generator, whose page adder would otherwise follow the input in the same cycle.
  always_comb begin
    aw_in = '0;
    if (issue_status) begin
      aw_in.id   = STATUS_ID;
      aw_in.addr = i_swr_addr;
    end else begin
      aw_in.id   = DATA_ID;
      aw_in.addr = pos_addr(gen_pos_r);
      aw_in.len  = 8'(gen_len - 1'b1);
    end
  end

  assign aw_push = issue_status || gen_write;

  bnt_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(2)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (aw_in),
      .i_pop  (o_axi_awvalid && i_axi_awready),
      .o_data (aw_head),
      .o_empty(aw_empty),
      .o_full (aw_full)
  );

  assign o_axi_awvalid = !aw_empty;
  assign o_axi_awid = aw_head.id;
  assign o_axi_awaddr = aw_head.addr;
  assign o_axi_awlen = aw_head.len;
  assign o_axi_awsize = BEAT_SIZE;
  assign o_axi_awburst = AXI_BURST_INCR;

  // status write

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_busy_r <= 1'b0;
      status_done_r <= 1'b0;
      status_resp_r <= '0;
    end else begin
      if (issue_status) status_busy_r <= 1'b1;
      else if (b_status) status_busy_r <= 1'b0;
      status_done_r <= b_status;
      if (b_status) status_resp_r <= i_axi_bresp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_status) status_data_r <= i_swr_data;
  end

  assign o_swr_done_valid = status_done_r;
  assign o_swr_done_resp  = status_resp_r;

  // scratchpad reads and skid buffer

  bnt_dma_wr_read #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_read (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept_store),
      .i_st         (i_st),
      .i_active     (store_active_r),
      .i_tile       (store_tile_r),
      .i_row_beats  (store_row_beats_r),
      .o_read_all   (read_all),
      .o_read_done  (read_done),
      .o_sp_rd_valid(o_sp_rd_valid),
      .o_sp_rd_buf  (o_sp_rd_buf),
      .o_sp_rd_addr (o_sp_rd_addr),
      .i_sp_rd_data (i_sp_rd_data),
      .o_skid_data  (skid_data),
      .o_skid_empty (skid_empty),
      .i_skid_pop   (skid_pop)
  );

  assign o_st_read_done = read_done;

  // write data channel

  assign queue_in.status = issue_status;
  assign queue_in.skip = gen_skip;
  assign queue_in.last_beat = issue_status ? 4'd0 : 4'(gen_len - 1'b1);
  assign queue_push = issue_status || gen_write || gen_skip;

  bnt_fifo #(
      .WIDTH($bits(wburst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (queue_in),
      .i_pop  (queue_pop),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_full (queue_full)
  );

  always_comb begin
    data_beat = '0;
    for (int unsigned e = 0; e < BEAT_ELEMS; e++) begin
      data_beat[e*SLOT_W+:FIELD_W] = skid_data[e*FIELD_W+:FIELD_W];
    end
  end

  always_comb begin
    o_axi_wvalid = 1'b0;
    o_axi_wdata  = data_beat;
    o_axi_wstrb  = '1;
    o_axi_wlast  = (w_beat_r == queue_head.last_beat);
    if (!queue_empty) begin
      if (queue_head.status) begin
        o_axi_wvalid = 1'b1;
        o_axi_wdata  = AXI_DATA_W'({status_data_r, STATUS_LSB'(0)});
        o_axi_wstrb  = STATUS_STRB;
        o_axi_wlast  = 1'b1;
      end else begin
        o_axi_wvalid = !queue_head.skip && !skid_empty;
      end
    end
  end

  assign w_fire = o_axi_wvalid && i_axi_wready;
  assign skid_pop = !queue_empty && !queue_head.status && !skid_empty &&
      (queue_head.skip || i_axi_wready);
  assign w_beat_end = queue_head.status || (w_beat_r == queue_head.last_beat);
  assign queue_pop = (w_fire || skid_pop) && w_beat_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
    end else if (queue_pop) begin
      w_beat_r <= '0;
    end else if (skid_pop) begin
      w_beat_r <= w_beat_r + 1'b1;
    end
  end

  // write responses, in order for the data ID, so the oldest burst names its store

  assign o_axi_bready = bready_r;
  assign b_data = i_axi_bvalid && bready_r && (i_axi_bid == DATA_ID);
  assign b_status = i_axi_bvalid && bready_r && (i_axi_bid == STATUS_ID);

  assign burst_in = '{tag: store_tag_r, beat: gen_beat_r};

  bnt_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURSTS)
  ) u_bursts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (gen_write),
      .i_data (burst_in),
      .i_pop  (b_data),
      .o_data (burst_head),
      .o_empty(burst_empty),
      .o_full (burst_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bready_r <= 1'b0;
    else bready_r <= 1'b1;
  end

  // first error response of each store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      if (accept_store) err_r[accept_tag_r] <= 1'b0;
      if (b_data && i_axi_bresp[1]) err_r[burst_head.tag] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_data && i_axi_bresp[1] && !err_r[burst_head.tag]) begin
      err_resp_r[burst_head.tag] <= i_axi_bresp;
      err_beat_r[burst_head.tag] <= burst_head.beat;
    end
  end

  // Two stages, as on the read side, where the beat is registered before it is looked up, so
  // that responses are ordered as they arrived at the ports.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_err_valid_r <= 1'b0;
      b_err_tag_r   <= '0;
      err_valid_r   <= 1'b0;
      err_tag_r     <= '0;
      err_slot_r    <= '0;
    end else begin
      b_err_valid_r <= b_data && i_axi_bresp[1] && !err_r[burst_head.tag];
      b_err_tag_r   <= burst_head.tag;
      err_valid_r   <= b_err_valid_r;
      err_tag_r     <= b_err_tag_r;
      err_slot_r    <= request_r[b_err_tag_r].slot;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_slot  = err_slot_r;
  assign err_first   = err_valid_r && i_err_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= '0;
    end else begin
      if (accept_store) first_r[accept_tag_r] <= 1'b0;
      if (err_first) first_r[err_tag_r] <= 1'b1;
    end
  end

  // The oldest store is done once its last burst is issued, its scratchpad reads are done and
  // no burst of it waits for a response. Its error address takes two more cycles, so the
  // request mux and the offset shift stay apart from the address adder.
  assign head_ready = head_tag_r != accept_tag_r && gen_end_r[head_tag_r] &&
      read_end_r[head_tag_r] && (burst_empty || burst_head.tag != head_tag_r);

  assign head = request_r[head_tag_r];

  always_ff @(posedge i_clk) begin
    finish_slot_r <= head.slot;
    finish_base_r <= head.base;
    finish_hi_next_r <= head.hi_next;
    finish_tag_r <= head_tag_r;
    finish_err_r <= err_r[head_tag_r];
    finish_first_r <= first_r[head_tag_r] || (err_first && err_tag_r == head_tag_r);
    finish_resp_r <= err_resp_r[head_tag_r];
    finish_offset_r <= burst_offset(
        head.tile, head.shift, INDEX_W'({err_beat_r[head_tag_r], 1'b0})
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_valid_r <= 1'b0;
      done_valid_r   <= 1'b0;
      done_r         <= '0;
    end else begin
      finish_valid_r <= head_ready;
      done_valid_r   <= finish_valid_r;
      if (finish_valid_r) begin
        done_r                  <= '0;
        done_r.slot             <= finish_slot_r;
        done_r.first_error      <= finish_first_r || (err_first && err_tag_r == finish_tag_r);
        done_r.status.code      <= finish_err_r ? ST_AXI_ERROR : ST_DONE;
        done_r.status.axi_write <= finish_err_r;
        done_r.status.axi_resp  <= finish_err_r ? finish_resp_r : 2'b00;
        if (finish_err_r)
          done_r.status.err_addr <= offset_addr(finish_base_r, finish_hi_next_r, finish_offset_r);
      end
    end
  end

  assign o_st_done_valid = done_valid_r;
  assign o_st_done = done_r;

  // assertions

  // the error event of a store's last response is due at the latest with its done
  error_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      finish_valid_r |-> !(b_err_valid_r && b_err_tag_r == finish_tag_r));

  first_error_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid_r && done_r.first_error |-> done_r.status.code == ST_AXI_ERROR);

  first_error_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_first |-> err_valid_r);

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awid, o_axi_awaddr, o_axi_awlen}
  ));

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> ({1'b0, o_axi_awaddr[PAGE_SHIFT-1:0]} +
      ((PAGE_SHIFT + 1)'(o_axi_awlen) + 1'b1) * (PAGE_SHIFT + 1)'(AXI_BEAT_BYTES)) <=
      (PAGE_SHIFT + 1)'(PAGE_BYTES));

  aw_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> o_axi_awaddr[BEAT_SHIFT-1:0] == '0 && o_axi_awlen < 8'(MAX_BURST_BEATS));

  known_data_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_data |-> !burst_empty);

  known_status_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_status |-> status_busy_r);

  known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_bvalid && o_axi_bready |-> i_axi_bid == DATA_ID || i_axi_bid == STATUS_ID);

  store_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_store |-> i_st.log_n != '0 && i_st.log_n <= LOG_N_W'(LOG_ONCHIP) &&
      i_st.addr[BEAT_SHIFT-1:0] == '0 && (!i_st.bitrev || i_st.tile) &&
      spad_fits(
      i_st.spad_base, i_st.log_n, LOG_ONCHIP
  ));

  // a bitrev tile is a square group of 2^log_rows rows
  tile_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_store && i_st.tile |-> i_st.tile_shrink <= 2'd2 &&
      i_st.log_n == i_st.log_rows + LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_st.tile_shrink) &&
      i_st.log_pitch >= LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_st.tile_shrink) &&
      {1'b0, i_st.log_rows} + {1'b0, i_st.log_pitch} <= (LOG_N_W + 1)'(MAX_LOG_N_LIMIT) &&
      row_aligned(
      i_st.addr[BEAT_SHIFT+TILE_BEAT_SHIFT-1:0], i_st.tile_shrink
  ) && (!i_st.bitrev || i_st.log_rows == LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_st.tile_shrink)));

  status_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_status |-> i_swr_addr[BEAT_SHIFT-1:0] == '0);

  open_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_store |-> open_r < OPEN_W'(OPEN));

  open_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid_r |-> open_r != '0);

  read_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_done |-> read_tag_r != accept_tag_r);

  front_ends_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gen_write || gen_skip) && gen_last |-> !gen_end_r[store_tag_r]);

`ifndef SYNTHESIS
  // stores in request order and bursts without a response, counted apart from the tags
  logic [31:0] accepted_r;
  logic [31:0] done_count_r;
  logic [TAGS-1:0][31:0] request_number_r;
  logic [31:0] finish_number_r;
  logic [31:0] done_number_r;
  logic [TAGS-1:0][BEAT_W:0] bursts_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r   <= '0;
      done_count_r <= '0;
      bursts_due_r <= '0;
    end else begin
      if (accept_store) begin
        accepted_r <= accepted_r + 1'b1;
        request_number_r[accept_tag_r] <= accepted_r;
      end
      if (done_valid_r) done_count_r <= done_count_r + 1'b1;
      for (int unsigned tag = 0; tag < TAGS; tag++) begin
        bursts_due_r[tag] <= bursts_due_r[tag] +
            (BEAT_W + 1)'(gen_write && store_tag_r == TAG_W'(tag)) -
            (BEAT_W + 1)'(b_data && burst_head.tag == TAG_W'(tag));
      end
    end
    finish_number_r <= request_number_r[head_tag_r];
    done_number_r   <= finish_number_r;
  end

  done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid_r |-> done_number_r == done_count_r && done_count_r < accepted_r);

  done_after_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready |-> bursts_due_r[head_tag_r] == '0 && !(b_data && burst_head.tag == head_tag_r));

  response_of_open_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_data |-> bursts_due_r[burst_head.tag] != '0 &&
      TAG_W'(burst_head.tag - head_tag_r) < TAG_W'(accept_tag_r - head_tag_r));
`endif

endmodule
