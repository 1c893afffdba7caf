module bnt_seq_fourstep_req
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P,
    parameter int unsigned BATCH_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [  JOB_ID_W-1:0] i_slot,
    input logic                  i_forward,
    input logic                  i_pointwise,
    input logic                  i_coset,
    input logic                  i_reverse_first,
    input logic [   LOG_N_W-1:0] i_log_n,
    input logic [           1:0] i_last_axis,
    input logic [AXI_ADDR_W-1:0] i_src,
    input logic [AXI_ADDR_W-1:0] i_dst,
    input logic [AXI_ADDR_W-1:0] i_src2,
    input logic [    SLOT_W-1:0] i_root,
    input logic [    SLOT_W-1:0] i_coset_gen,
    input logic [    SLOT_W-1:0] i_ninv,

    input logic       i_geometry,
    input logic       i_stride,
    input logic       i_block,
    input logic [1:0] i_pass,
    input logic [1:0] i_tw_pass,

    input logic               i_tw_go,
    input logic               i_ld_go,
    input logic               i_ld_second,
    input logic               i_cmp_go,
    input logic               i_st_go,
    input logic [BATCH_W-1:0] i_ld_batch,
    input logic               i_cmp_buf,
    input logic [BATCH_W-1:0] i_st_batch,

    output tw_req_t  o_tw_req,
    output dma_req_t o_ld,
    output cmp_req_t o_cmp,
    output dma_req_t o_st
);

  localparam int unsigned COLUMN_LOG = LOG_ONCHIP - TILE_LOG_W;
  localparam logic [255:0] MONT_ONE = r_mod_p(MODULUS, FIELD_W);
  localparam logic [AXI_ADDR_W-1:0] TILE_BYTES = AXI_ADDR_W'(SLOT_BYTES << TILE_LOG_W);
  localparam logic [INDEX_W-1:0] TILE_ELEMS = INDEX_W'(1 << TILE_LOG_W);
  localparam int unsigned LD = 0;
  localparam int unsigned ST = 1;
  localparam int unsigned LD2 = 2;

  typedef logic [BATCH_W-1:0] batch_t;

  // pass geometry
  logic                                      column_r;
  logic                                      coset_pass_r;
  logic     [   LOG_N_W-1:0]                 log_m_r;
  logic     [   LOG_N_W-1:0]                 pitch_r;
  batch_t                                    wrap_mask_r;
  logic     [AXI_ADDR_W-1:0]                 block_bytes_r;
  logic     [   INDEX_W-1:0]                 block_elems_r;

  // batch addresses, one generator each for loads, stores and second-source loads
  logic     [           2:0][AXI_ADDR_W-1:0] base;
  logic     [           2:0][AXI_ADDR_W-1:0] addr_r;
  logic     [           2:0][AXI_ADDR_W-1:0] block_addr_r;
  logic     [           2:0][   INDEX_W-1:0] index_r;
  logic     [           2:0][   INDEX_W-1:0] block_index_r;
  logic     [           2:0]                 advance;
  logic     [           2:0]                 wrap;

  tw_req_t                                   tw_req_r;
  dma_req_t                                  ld_req_r;
  cmp_req_t                                  cmp_req_r;
  dma_req_t                                  st_req_r;

  logic     [           1:0]                 pass_axis;
  logic     [           1:0]                 tw_axis;
  logic                                      tw_column;
  logic     [   LOG_N_W-1:0]                 tw_log_m;

  // pass geometry from the axis (1 to 3), axis 1 has the largest stride
  function automatic logic [1:0] axis_of(input logic forward, input logic [1:0] last_axis,
                                         input logic [1:0] pass);
    return forward ? pass + 2'd1 : last_axis - pass;
  endfunction

  function automatic logic [LOG_N_W-1:0] log_m_of(
      input logic [LOG_N_W-1:0] log_n, input logic [1:0] last_axis, input logic [1:0] axis);
    if (axis != last_axis) return LOG_N_W'(COLUMN_LOG);
    return log_n - LOG_N_W'(COLUMN_LOG) * LOG_N_W'(last_axis - 2'd1);
  endfunction

  function automatic logic [LOG_N_W-1:0] pitch_of(input logic [LOG_N_W-1:0] log_n,
                                                  input logic [1:0] axis);
    return log_n - LOG_N_W'(COLUMN_LOG) * LOG_N_W'(axis);
  endfunction

  assign pass_axis = axis_of(i_forward, i_last_axis, i_pass);
  assign tw_axis   = axis_of(i_forward, i_last_axis, i_tw_pass);
  assign tw_column = tw_axis != i_last_axis;
  assign tw_log_m  = log_m_of(i_log_n, i_last_axis, tw_axis);

  // pointwise chunks are row batches of a single pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_r <= 1'b0;
      coset_pass_r <= 1'b0;
      log_m_r <= '0;
      pitch_r <= '0;
      wrap_mask_r <= '0;
      block_bytes_r <= '0;
      block_elems_r <= '0;
    end else begin
      if (i_geometry) begin
        column_r <= !i_pointwise && pass_axis != i_last_axis;
        coset_pass_r <= i_coset && pass_axis == 2'd1;
        log_m_r <= i_pointwise ? LOG_N_W'(LOG_ONCHIP) : log_m_of(i_log_n, i_last_axis, pass_axis);
        pitch_r <= !i_pointwise && pass_axis != i_last_axis ? pitch_of(i_log_n, pass_axis) : '0;
      end
      // column batches move to the next block after 2^(pitch-3) batches, row batches every batch
      if (i_stride) begin
        wrap_mask_r <= column_r ? ~(~batch_t'(0) << (pitch_r - LOG_N_W'(TILE_LOG_W))) : '0;
        block_bytes_r <= AXI_ADDR_W'(SLOT_BYTES) <<
            (column_r ? pitch_r + LOG_N_W'(COLUMN_LOG) : LOG_N_W'(LOG_ONCHIP));
        block_elems_r <= INDEX_W'(1) <<
            (column_r ? pitch_r + LOG_N_W'(COLUMN_LOG) : LOG_N_W'(LOG_ONCHIP));
      end
    end
  end

  // running batch addresses, one add per register and cycle
  assign base[LD]  = i_pass == '0 && !i_reverse_first ? i_src : i_dst;
  assign base[ST]  = i_dst;
  assign base[LD2] = i_src2;
  assign advance   = {i_ld_second, i_st_go, i_ld_go};
  assign wrap[LD]  = (i_ld_batch & wrap_mask_r) == wrap_mask_r;
  assign wrap[ST]  = (i_st_batch & wrap_mask_r) == wrap_mask_r;
  // second-source loads only come with row batches, which wrap every batch
  assign wrap[LD2] = 1'b1;

  for (genvar channel = 0; channel < 3; channel++) begin : g_address
    always_ff @(posedge i_clk) begin
      if (i_stride) begin
        addr_r[channel]  <= base[channel];
        index_r[channel] <= '0;
      end else if (i_block) begin
        block_addr_r[channel]  <= addr_add(addr_r[channel], block_bytes_r);
        block_index_r[channel] <= block_elems_r;
      end else if (advance[channel]) begin
        if (wrap[channel]) begin
          addr_r[channel] <= block_addr_r[channel];
          index_r[channel] <= block_index_r[channel];
          block_addr_r[channel] <= addr_add(block_addr_r[channel], block_bytes_r);
          block_index_r[channel] <= block_index_r[channel] + block_elems_r;
        end else begin
          addr_r[channel]  <= addr_add(addr_r[channel], TILE_BYTES);
          index_r[channel] <= index_r[channel] + TILE_ELEMS;
        end
      end
    end
  end

  // requests
  always_ff @(posedge i_clk) begin
    if (i_tw_go) begin
      tw_req_r <= '0;
      tw_req_r.slot <= i_slot;
      tw_req_r.root <= i_root;
      tw_req_r.log_n <= tw_log_m;
      tw_req_r.pre_squares <= i_log_n - tw_log_m;
      tw_req_r.stage_buf <= 1'b0;
      tw_req_r.factor_buf <= 1'b1;
      tw_req_r.factor_start <= !i_forward && tw_axis == 2'd1 ? i_ninv : MONT_ONE;
      // the coset table of the axis-1 pass goes to the stage buffer above the stage tables
      if (i_coset && tw_axis == 2'd1) begin
        tw_req_r.factor_en <= 1'b1;
        tw_req_r.factor_in_stage <= 1'b1;
        tw_req_r.factor_step <= i_coset_gen;
        tw_req_r.factor_squares <= i_log_n - LOG_N_W'(COLUMN_LOG);
        tw_req_r.stream_coset <= 1'b1;
      end
      if (tw_column) begin
        tw_req_r.stream_en <= 1'b1;
        tw_req_r.stream_squares <= LOG_N_W'(COLUMN_LOG) * LOG_N_W'(tw_axis - 2'd1);
        tw_req_r.stream_log_wrap <= pitch_of(i_log_n, tw_axis) - LOG_N_W'(TILE_LOG_W);
        tw_req_r.stream_log_batches <= i_log_n - LOG_N_W'(LOG_ONCHIP);
      end
    end

    if (i_ld_go) begin
      ld_req_r <= '0;
      ld_req_r.slot <= i_slot;
      ld_req_r.addr <= addr_r[LD];
      ld_req_r.log_n <= LOG_N_W'(LOG_ONCHIP);
      ld_req_r.buf_sel <= i_ld_batch[0];
      ld_req_r.tile <= column_r;
      ld_req_r.log_rows <= column_r ? LOG_N_W'(COLUMN_LOG) : '0;
      ld_req_r.log_pitch <= pitch_r;
      ld_req_r.index_base <= index_r[LD];
    end else if (i_ld_second) begin
      ld_req_r.addr <= addr_r[LD2];
      ld_req_r.to_twiddle <= 1'b1;
    end

    if (i_cmp_go) begin
      cmp_req_r <= '0;
      cmp_req_r.slot <= i_slot;
      cmp_req_r.buf_sel <= i_cmp_buf;
      cmp_req_r.log_n <= LOG_N_W'(LOG_ONCHIP);
      cmp_req_r.log_m <= log_m_r;
      cmp_req_r.dif <= i_forward;
      cmp_req_r.pre_scale <= column_r && !i_forward;
      cmp_req_r.post_scale <= column_r && i_forward;
      cmp_req_r.scale_table <= column_r;
      cmp_req_r.stage_buf <= 1'b0;
      cmp_req_r.factor_buf <= 1'b1;
      cmp_req_r.factor_wait <= column_r;
      cmp_req_r.coset_pre <= coset_pass_r && i_forward;
      cmp_req_r.coset_post <= coset_pass_r && !i_forward;
      // pointwise chunks take the second source from the twiddle buffer of the batch
      if (i_pointwise) begin
        cmp_req_r.dif <= 1'b0;
        cmp_req_r.pre_scale <= 1'b1;
        cmp_req_r.skip_stages <= 1'b1;
        cmp_req_r.scale_table <= 1'b1;
        cmp_req_r.factor_buf <= i_cmp_buf;
      end
    end

    if (i_st_go) begin
      st_req_r <= '0;
      st_req_r.slot <= i_slot;
      st_req_r.addr <= addr_r[ST];
      st_req_r.log_n <= LOG_N_W'(LOG_ONCHIP);
      st_req_r.buf_sel <= i_st_batch[0];
      st_req_r.tile <= column_r;
      st_req_r.log_rows <= column_r ? LOG_N_W'(COLUMN_LOG) : '0;
      st_req_r.log_pitch <= pitch_r;
      st_req_r.index_base <= index_r[ST];
    end
  end

  assign o_tw_req = tw_req_r;
  assign o_ld = ld_req_r;
  assign o_cmp = cmp_req_r;
  assign o_st = st_req_r;

  // assertions
  a_coset_axis_one :
  assert property (@(posedge i_clk)
      i_cmp_go |=> !(o_cmp.coset_pre || o_cmp.coset_post) ||
      (i_coset && !i_pointwise && column_r && pass_axis == 2'd1));

  a_coset_table_axis_one :
  assert property (@(posedge i_clk)
      i_tw_go |=> !o_tw_req.factor_in_stage || (o_tw_req.stream_en && o_tw_req.stream_coset &&
      o_tw_req.factor_en && !o_tw_req.factor_bitrev));

  a_second_source_rows :
  assert property (@(posedge i_clk) i_ld_second |-> i_pointwise && !column_r);

  a_one_step :
  assert property (@(posedge i_clk) !(i_stride && i_block));

endmodule
