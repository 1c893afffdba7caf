module bnt_dma_rd
  import bnt_pkg::*;
  import bnt_dma_pkg::*;
#(
    parameter int unsigned  LOG_ONCHIP = 12,
    parameter int unsigned  FIELD_W    = 256,
    parameter logic [255:0] MODULUS    = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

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

    input  logic                  i_dfetch_valid,
    input  logic [AXI_ADDR_W-1:0] i_dfetch_addr,
    output logic                  o_dfetch_ready,
    output logic                  o_desc_valid,
    output logic [AXI_DATA_W-1:0] o_desc_data,
    output logic                  o_desc_last,
    output logic [           1:0] o_desc_resp,

    input  logic      i_ld_valid,
    input  dma_req_t  i_ld,
    output logic      o_ld_ready,
    output logic      o_ld_done_valid,
    output dma_done_t o_ld_done,

    output logic                o_err_valid,
    output logic [JOB_ID_W-1:0] o_err_slot,
    input  logic                i_err_first,

    output logic                       o_sp_wr_valid,
    output logic                       o_sp_wr_buf,
    output logic [1:0][LOG_ONCHIP-1:0] o_sp_wr_addr,
    output logic [1:0][   FIELD_W-1:0] o_sp_wr_data,
    output logic                       o_tw_wr_valid,
    output logic                       o_tw_wr_buf,
    output logic [1:0][LOG_ONCHIP-1:0] o_tw_wr_addr,
    output logic [1:0][   FIELD_W-1:0] o_tw_wr_data
);

  localparam int unsigned TAGS = 1 << AXI_ID_W;
  localparam int unsigned DATA_TAGS = TAGS - 1;
  localparam int unsigned LOADS = 4;
  localparam int unsigned LOAD_W = $clog2(LOADS);
  localparam int unsigned ELEM_W = LOG_ONCHIP;
  localparam int unsigned BEAT_W = LOG_ONCHIP;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned OUTSTANDING_W = AXI_ID_W + 1;
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNKS = SLOT_W / CHUNK_W;
  localparam int unsigned BEAT_ELEMS = ELEMS_PER_BEAT;

  // loads in flight, allocated at the tail and retired in order at the head
  logic [LOADS-1:0] load_valid_r;
  dma_req_t [LOADS-1:0] load_req_r;
  logic [LOADS-1:0] load_issued_r;
  logic [LOADS-1:0][LOG_N_W-1:0] load_shift_r;
  logic [LOADS-1:0][OUTSTANDING_W-1:0] load_outstanding_r;
  logic [LOADS-1:0] load_err_r;
  logic [LOADS-1:0][1:0] load_err_resp_r;
  logic [LOADS-1:0][ELEM_W-1:0] load_err_elem_r;
  logic [LOADS-1:0] load_first_r;
  logic [LOADS-1:0] load_noncanonical_r;
  logic [LOADS-1:0][ELEM_W-1:0] load_noncanonical_index_r;
  logic [LOAD_W-1:0] load_head_r;
  logic [LOAD_W-1:0] load_tail_r;

  // burst generator
  logic gen_active_r;
  logic [LOAD_W-1:0] gen_load_r;
  logic gen_tile_r;
  logic [BURST_BEATS_W-1:0] gen_row_beats_r;
  logic gen_bitrev_r;
  logic [LOG_N_W-1:0] gen_rows_r;
  logic [LOG_N_W-1:0] gen_pitch_r;
  logic [ELEM_W-1:0] gen_spad_base_r;
  logic [ELEM_W-1:0] gen_row_r;
  logic [ELEM_W-1:0] gen_spad;
  burst_pos_t gen_pos_r;
  logic [BEAT_W-1:0] gen_beat_r;
  logic [BEAT_W-1:0] gen_left_r;
  logic [BURST_BEATS_W-1:0] gen_len;
  logic gen_last;
  logic gen_stop;

  // read address register
  logic ar_valid_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [7:0] ar_len_r;
  logic ar_free;
  logic issue_desc;
  logic issue_data;
  logic accept_load;

  // tag table
  logic desc_busy_r;
  logic [TAGS-1:0] tag_free_r;
  logic [TAGS-1:0][LOAD_W-1:0] tag_load_r;
  logic [TAGS-1:0][ELEM_W-1:0] tag_elem_r;
  logic [TAGS-1:0][ELEM_W-1:0] tag_spad_r;
  logic [TAGS-1:0][COUNT_W-1:0] tag_count_r;
  logic [TAGS-1:0][COUNT_W-1:0] tag_len_r;
  logic [AXI_ID_W-1:0] free_tag;
  logic free_any;

  // captured read beat
  logic rready_r;
  logic beat_valid_r;
  logic [AXI_ID_W-1:0] beat_id_r;
  logic [AXI_DATA_W-1:0] beat_data_r;
  logic [1:0] beat_resp_r;
  logic beat_last_r;
  logic beat_data;
  logic beat_ok;
  logic beat_err;

  // tag lookup
  logic [LOAD_W-1:0] lookup_load;
  logic lookup_bitrev;
  logic lookup_twiddle;
  logic lookup_buf;
  logic lookup_tile;
  logic [LOG_N_W-1:0] lookup_log_n;
  logic [LOG_N_W-1:0] lookup_log_rows;
  logic [ELEM_W-1:0] lookup_elem;
  logic [ELEM_W-1:0] lookup_spad;
  logic [BEAT_ELEMS-1:0][ELEM_W-1:0] lookup_addr;
  logic [BEAT_ELEMS-1:0][CHUNKS-1:0] lookup_gt;
  logic [BEAT_ELEMS-1:0][CHUNKS-1:0] lookup_eq;

  // scratchpad or twiddle write
  logic wr_valid_r;
  logic wr_twiddle_r;
  logic wr_buf_r;
  logic [BEAT_ELEMS-1:0][LOG_ONCHIP-1:0] wr_addr_r;
  logic [BEAT_ELEMS-1:0][FIELD_W-1:0] wr_data_r;

  // canonical check and retire
  logic check_valid_r;
  logic check_ok_r;
  logic check_last_r;
  logic [LOAD_W-1:0] check_load_r;
  logic [ELEM_W-1:0] check_elem_r;
  logic [BEAT_ELEMS-1:0][CHUNKS-1:0] check_gt_r;
  logic [BEAT_ELEMS-1:0][CHUNKS-1:0] check_eq_r;
  logic [BEAT_ELEMS-1:0] check_noncanonical;
  logic check_offends;
  logic [ELEM_W-1:0] check_index;

  // first error response of a load, to the job's error order
  logic err_valid_r;
  logic [JOB_ID_W-1:0] err_slot_r;
  logic [LOAD_W-1:0] err_load_r;

  // completion
  logic head_done;
  dma_done_t head_status;
  logic [AXI_ADDR_W-1:0] head_addr;
  logic head_tile;
  logic [1:0] head_shrink;
  logic [LOG_N_W-1:0] head_shift;
  logic [INDEX_W-1:0] head_index_base;
  logic retire_valid_r;
  dma_done_t retire_r;
  logic [AXI_ADDR_W-1:0] retire_base_r;
  logic [ADDR_HI_W-1:0] retire_hi_next_r;
  logic [ADDR_LO_W-1:0] retire_err_offset_r;
  logic [INDEX_W-1:0] retire_index_base_r;
  logic [INDEX_W-1:0] retire_noncanonical_offset_r;
  logic done_valid_r;
  dma_done_t done_r;

  // burst generator

  assign gen_len = gen_tile_r ? gen_row_beats_r : burst_beats(
      gen_pos_r.beat, (INDEX_W + 1)'(gen_left_r)
  );
  assign gen_last = (BEAT_W'(gen_len) == gen_left_r);
  assign gen_stop = gen_active_r && load_err_r[gen_load_r];

  always_comb begin
    free_tag = '0;
    free_any = 1'b0;
    for (int unsigned t = 0; t < DATA_TAGS; t++) begin
      if (tag_free_r[t] && !free_any) begin
        free_tag = AXI_ID_W'(t);
        free_any = 1'b1;
      end
    end
  end

  assign ar_free = !ar_valid_r || i_axi_arready;
  assign issue_desc = ar_free && i_dfetch_valid && !desc_busy_r;
  assign issue_data = ar_free && !issue_desc && gen_active_r && !gen_stop && free_any;
  assign accept_load = i_ld_valid && o_ld_ready;

  assign o_dfetch_ready = issue_desc;
  assign o_ld_ready = !gen_active_r && !load_valid_r[load_tail_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r    <= 1'b0;
      gen_load_r      <= '0;
      gen_tile_r      <= 1'b0;
      gen_row_beats_r <= '0;
      gen_bitrev_r    <= 1'b0;
      gen_rows_r      <= '0;
      gen_pitch_r     <= '0;
      gen_spad_base_r <= '0;
      gen_row_r       <= '0;
      gen_pos_r       <= '0;
      gen_beat_r      <= '0;
      gen_left_r      <= '0;
    end else if (accept_load) begin
      gen_active_r    <= 1'b1;
      gen_load_r      <= load_tail_r;
      gen_tile_r      <= i_ld.tile;
      gen_row_beats_r <= row_beats(i_ld.tile_shrink);
      gen_bitrev_r    <= i_ld.bitrev;
      gen_rows_r      <= i_ld.log_rows;
      gen_pitch_r     <= i_ld.log_pitch;
      gen_spad_base_r <= ELEM_W'(i_ld.spad_base);
      gen_row_r       <= '0;
      gen_pos_r       <= pos_start(i_ld.addr[AXI_ADDR_W-1:BEAT_SHIFT], i_ld.tile, i_ld.log_pitch);
      gen_beat_r      <= '0;
      gen_left_r      <= BEAT_W'(vector_beats(i_ld.log_n));
    end else if (gen_stop) begin
      gen_active_r <= 1'b0;
    end else if (issue_data) begin
      gen_pos_r  <= pos_advance(gen_pos_r, gen_tile_r, gen_pitch_r, gen_len);
      gen_beat_r <= gen_beat_r + BEAT_W'(gen_len);
      gen_left_r <= gen_left_r - BEAT_W'(gen_len);
      gen_row_r  <= gen_row_r + 1'b1;
      if (gen_last) gen_active_r <= 1'b0;
    end
  end

  // scratchpad address of the burst's first element, apart from the column part of a tile
  assign gen_spad = gen_spad_base_r | (gen_tile_r ? ELEM_W'(row_spad_addr(
      MAX_LOG_N_LIMIT'(gen_row_r), gen_rows_r, gen_bitrev_r
  )) : '0);

  // read address channel

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_id_r    <= '0;
      ar_addr_r  <= '0;
      ar_len_r   <= '0;
    end else if (issue_desc) begin
      ar_valid_r <= 1'b1;
      ar_id_r    <= DESC_TAG;
      ar_addr_r  <= i_dfetch_addr;
      ar_len_r   <= 8'd1;
    end else if (issue_data) begin
      ar_valid_r <= 1'b1;
      ar_id_r    <= free_tag;
      ar_addr_r  <= pos_addr(gen_pos_r);
      ar_len_r   <= 8'(gen_len - 1'b1);
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arlen = ar_len_r;
  assign o_axi_arsize = BEAT_SIZE;
  assign o_axi_arburst = AXI_BURST_INCR;

  // read data capture

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r     <= 1'b0;
      beat_valid_r <= 1'b0;
    end else begin
      rready_r     <= 1'b1;
      beat_valid_r <= i_axi_rvalid && rready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && rready_r) begin
      beat_id_r   <= i_axi_rid;
      beat_data_r <= i_axi_rdata;
      beat_resp_r <= i_axi_rresp;
      beat_last_r <= i_axi_rlast;
    end
  end

  assign o_axi_rready = rready_r;
  assign beat_data = beat_valid_r && (beat_id_r != DESC_TAG);
  assign beat_ok = (beat_resp_r == AXI_RESP_OKAY);
  assign beat_err = beat_data && beat_resp_r[1];

  assign o_desc_valid = beat_valid_r && (beat_id_r == DESC_TAG);
  assign o_desc_data = beat_data_r;
  assign o_desc_last = beat_last_r;
  assign o_desc_resp = beat_resp_r;

  // tag table

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_busy_r <= 1'b0;
      tag_free_r  <= {1'b0, {DATA_TAGS{1'b1}}};
    end else begin
      if (issue_desc) desc_busy_r <= 1'b1;
      else if (o_desc_valid && beat_last_r) desc_busy_r <= 1'b0;
      if (issue_data) tag_free_r[free_tag] <= 1'b0;
      if (beat_data && beat_last_r) tag_free_r[beat_id_r] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_load_r  <= '0;
      tag_elem_r  <= '0;
      tag_spad_r  <= '0;
      tag_count_r <= '0;
      tag_len_r   <= '0;
    end else begin
      if (beat_data) tag_count_r[beat_id_r] <= tag_count_r[beat_id_r] + 1'b1;
      if (issue_data) begin
        tag_load_r[free_tag]  <= gen_load_r;
        tag_elem_r[free_tag]  <= {gen_beat_r[BEAT_W-2:0], 1'b0};
        tag_spad_r[free_tag]  <= gen_spad;
        tag_count_r[free_tag] <= '0;
        tag_len_r[free_tag]   <= COUNT_W'(gen_len - 1'b1);
      end
    end
  end

  // element addresses and split compare

  assign lookup_load = tag_load_r[beat_id_r];
  assign lookup_bitrev = load_req_r[lookup_load].bitrev;
  assign lookup_twiddle = load_req_r[lookup_load].to_twiddle;
  assign lookup_buf = load_req_r[lookup_load].buf_sel;
  assign lookup_tile = load_req_r[lookup_load].tile;
  assign lookup_log_n = load_req_r[lookup_load].log_n;
  assign lookup_log_rows = load_req_r[lookup_load].log_rows;
  assign lookup_elem = tag_elem_r[beat_id_r] + ELEM_W'({tag_count_r[beat_id_r], 1'b0});
  assign lookup_spad = tag_spad_r[beat_id_r];

  always_comb begin
    for (int unsigned e = 0; e < BEAT_ELEMS; e++) begin
      logic [ELEM_W-1:0] index;
      index = lookup_elem | ELEM_W'(e);
      // a tile burst is one row, so the column is the beat within the burst
      if (lookup_tile) begin
        lookup_addr[e] = lookup_spad |
            ELEM_W'(column_spad_addr({tag_count_r[beat_id_r][TILE_LOG_W-2:0], 1'(e)},
                                     lookup_log_rows, lookup_bitrev));
      end else if (lookup_bitrev) begin
        lookup_addr[e] = lookup_spad | ELEM_W'(bitrev(MAX_LOG_N_LIMIT'(index), lookup_log_n));
      end else begin
        lookup_addr[e] = lookup_spad | index;
      end
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        lookup_gt[e][c] = beat_data_r[e*SLOT_W+c*CHUNK_W+:CHUNK_W] > MODULUS[c*CHUNK_W+:CHUNK_W];
        lookup_eq[e][c] = beat_data_r[e*SLOT_W+c*CHUNK_W+:CHUNK_W] == MODULUS[c*CHUNK_W+:CHUNK_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r    <= 1'b0;
      check_valid_r <= 1'b0;
    end else begin
      wr_valid_r    <= beat_data && beat_ok;
      check_valid_r <= beat_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_data) begin
      wr_twiddle_r <= lookup_twiddle;
      wr_buf_r     <= lookup_buf;
      wr_addr_r    <= lookup_addr;
      for (int unsigned e = 0; e < BEAT_ELEMS; e++) begin
        wr_data_r[e] <= beat_data_r[e*SLOT_W+:FIELD_W];
      end
      check_ok_r   <= beat_ok;
      check_last_r <= beat_last_r;
      check_load_r <= lookup_load;
      check_elem_r <= lookup_elem;
      check_gt_r   <= lookup_gt;
      check_eq_r   <= lookup_eq;
    end
  end

  assign o_sp_wr_valid = wr_valid_r && !wr_twiddle_r;
  assign o_sp_wr_buf   = wr_buf_r;
  assign o_sp_wr_addr  = wr_addr_r;
  assign o_sp_wr_data  = wr_data_r;
  assign o_tw_wr_valid = wr_valid_r && wr_twiddle_r;
  assign o_tw_wr_buf   = wr_buf_r;
  assign o_tw_wr_addr  = wr_addr_r;
  assign o_tw_wr_data  = wr_data_r;

  // A slot with a bit at or above FIELD_W set is at least 2^FIELD_W, which exceeds MODULUS,
  // so the single 256-bit comparison also covers the zero-padding rule.
  always_comb begin
    for (int unsigned e = 0; e < BEAT_ELEMS; e++) begin
      logic ge;
      ge = 1'b1;
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        ge = check_gt_r[e][c] || (check_eq_r[e][c] && ge);
      end
      check_noncanonical[e] = ge;
    end
  end

  assign check_offends = check_valid_r && check_ok_r && (|check_noncanonical);
  assign check_index   = check_noncanonical[0] ? check_elem_r : (check_elem_r | ELEM_W'(1'b1));

  // load contexts

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r              <= '0;
      load_req_r                <= '0;
      load_shift_r              <= '0;
      load_issued_r             <= '0;
      load_outstanding_r        <= '0;
      load_err_r                <= '0;
      load_err_resp_r           <= '0;
      load_err_elem_r           <= '0;
      load_first_r              <= '0;
      load_noncanonical_r       <= '0;
      load_noncanonical_index_r <= '0;
      load_head_r               <= '0;
      load_tail_r               <= '0;
    end else begin
      for (int unsigned l = 0; l < LOADS; l++) begin
        load_outstanding_r[l] <= load_outstanding_r[l]
            + OUTSTANDING_W'(issue_data && (gen_load_r == LOAD_W'(l)))
            - OUTSTANDING_W'(check_valid_r && check_last_r && (check_load_r == LOAD_W'(l)));

        if (beat_err && (lookup_load == LOAD_W'(l)) && !load_err_r[l]) begin
          load_err_r[l]      <= 1'b1;
          load_err_resp_r[l] <= beat_resp_r;
          load_err_elem_r[l] <= tag_elem_r[beat_id_r];
        end

        if (check_offends && (check_load_r == LOAD_W'(l))) begin
          if (!load_noncanonical_r[l] || (check_index < load_noncanonical_index_r[l])) begin
            load_noncanonical_r[l]       <= 1'b1;
            load_noncanonical_index_r[l] <= check_index;
          end
        end
      end

      if (gen_stop || (issue_data && gen_last)) load_issued_r[gen_load_r] <= 1'b1;
      if (err_valid_r && i_err_first) load_first_r[err_load_r] <= 1'b1;

      if (accept_load) begin
        load_valid_r[load_tail_r]        <= 1'b1;
        load_req_r[load_tail_r]          <= i_ld;
        load_shift_r[load_tail_r]        <= row_shift(i_ld.log_pitch, i_ld.tile_shrink);
        load_issued_r[load_tail_r]       <= 1'b0;
        load_err_r[load_tail_r]          <= 1'b0;
        load_first_r[load_tail_r]        <= 1'b0;
        load_noncanonical_r[load_tail_r] <= 1'b0;
        load_tail_r                      <= load_tail_r + 1'b1;
      end

      if (head_done) begin
        load_valid_r[load_head_r] <= 1'b0;
        load_head_r               <= load_head_r + 1'b1;
      end
    end
  end

  // The event leaves two cycles after the beat is taken, as the write side's does, so that
  // responses are ordered as they arrived at the ports.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_slot_r  <= '0;
      err_load_r  <= '0;
    end else begin
      err_valid_r <= beat_err && !load_err_r[lookup_load];
      err_slot_r  <= load_req_r[lookup_load].slot;
      err_load_r  <= lookup_load;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_slot = err_slot_r;

  // completion in request order

  assign head_done = load_valid_r[load_head_r] && load_issued_r[load_head_r] &&
      (load_outstanding_r[load_head_r] == '0);

  assign head_addr = load_req_r[load_head_r].addr;
  assign head_tile = load_req_r[load_head_r].tile;
  assign head_shrink = load_req_r[load_head_r].tile_shrink;
  assign head_shift = load_shift_r[load_head_r];
  assign head_index_base = load_req_r[load_head_r].index_base;

  always_comb begin
    head_status = '0;
    head_status.slot = load_req_r[load_head_r].slot;
    head_status.first_error = load_first_r[load_head_r];
    if (load_err_r[load_head_r]) begin
      head_status.status.code = ST_AXI_ERROR;
      head_status.status.axi_resp = load_err_resp_r[load_head_r];
    end else if (load_noncanonical_r[load_head_r]) begin
      head_status.status.code = ST_NON_CANONICAL;
    end else begin
      head_status.status.code = ST_DONE;
    end
  end

  // Offsets are formed from the context multiplexer, and the index and error address from the
  // offsets a cycle later, to keep the multiplexer apart from the adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_valid_r               <= 1'b0;
      retire_r                     <= '0;
      retire_base_r                <= '0;
      retire_hi_next_r             <= '0;
      retire_err_offset_r          <= '0;
      retire_index_base_r          <= '0;
      retire_noncanonical_offset_r <= '0;
      done_valid_r                 <= 1'b0;
      done_r                       <= '0;
    end else begin
      retire_valid_r <= head_done;
      if (head_done) begin
        retire_r <= head_status;
        retire_base_r <= head_addr;
        retire_hi_next_r <= head_addr[AXI_ADDR_W-1:ADDR_LO_W] + 1'b1;
        retire_err_offset_r <= burst_offset(
            head_tile, head_shift, INDEX_W'(load_err_elem_r[load_head_r])
        );
        retire_index_base_r <= head_index_base;
        retire_noncanonical_offset_r <= elem_offset(
            head_tile, head_shift, head_shrink, INDEX_W'(load_noncanonical_index_r[load_head_r])
        );
      end
      done_valid_r <= retire_valid_r;
      if (retire_valid_r) begin
        done_r <= retire_r;
        if (retire_r.status.code == ST_AXI_ERROR) begin
          done_r.status.err_addr <=
              offset_addr(retire_base_r, retire_hi_next_r, retire_err_offset_r);
        end
        if (retire_r.status.code == ST_NON_CANONICAL) begin
          done_r.status.index <= retire_index_base_r + retire_noncanonical_offset_r;
        end
      end
    end
  end

  assign o_ld_done_valid = done_valid_r;
  assign o_ld_done = done_r;

  // assertions

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));

  ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> ({1'b0, o_axi_araddr[PAGE_SHIFT-1:0]} +
      ((PAGE_SHIFT + 1)'(o_axi_arlen) + 1'b1) * (PAGE_SHIFT + 1)'(AXI_BEAT_BYTES)) <=
      (PAGE_SHIFT + 1)'(PAGE_BYTES));

  ar_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> o_axi_araddr[BEAT_SHIFT-1:0] == '0 && o_axi_arlen < 8'(MAX_BURST_BEATS));

  tag_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_data |-> free_any);

  known_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_rvalid && o_axi_rready |->
      (i_axi_rid == DESC_TAG) ? desc_busy_r : !tag_free_r[i_axi_rid]);

  burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_data |-> beat_last_r == (tag_count_r[beat_id_r] == tag_len_r[beat_id_r]));

  load_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_load |-> i_ld.log_n != '0 && i_ld.log_n <= LOG_N_W'(LOG_ONCHIP) &&
      i_ld.addr[BEAT_SHIFT-1:0] == '0 && spad_fits(
      i_ld.spad_base, i_ld.log_n, LOG_ONCHIP
  ));

  // a bitrev tile is a square group of 2^log_rows rows
  tile_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept_load && i_ld.tile |-> i_ld.tile_shrink <= 2'd2 &&
      i_ld.log_n == i_ld.log_rows + LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_ld.tile_shrink) &&
      i_ld.log_pitch >= LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_ld.tile_shrink) &&
      {1'b0, i_ld.log_rows} + {1'b0, i_ld.log_pitch} <= (LOG_N_W + 1)'(MAX_LOG_N_LIMIT) &&
      row_aligned(
      i_ld.addr[BEAT_SHIFT+TILE_BEAT_SHIFT-1:0], i_ld.tile_shrink
  ) && (!i_ld.bitrev || i_ld.log_rows == LOG_N_W'(TILE_LOG_W) - LOG_N_W'(i_ld.tile_shrink)));

  outstanding_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r && check_last_r |-> load_outstanding_r[check_load_r] != '0);

  // a load completes no earlier than the cycle after its error event
  error_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_done |-> !(err_valid_r && err_load_r == load_head_r));

  first_error_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_done && load_first_r[load_head_r] |-> load_err_r[load_head_r]);

  first_error_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_first |-> err_valid_r);

  outstanding_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_data |-> load_outstanding_r[gen_load_r] != '1);

endmodule
