module bnt_seq_fourstep
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [  JOB_ID_W-1:0] i_slot,
    input logic                  i_forward,
    input logic [   LOG_N_W-1:0] i_log_n,
    input logic [AXI_ADDR_W-1:0] i_src,
    input logic [AXI_ADDR_W-1:0] i_dst,
    input logic [    SLOT_W-1:0] i_root,
    input logic                  i_abort,

    output logic        o_result_valid,
    output job_status_t o_result,

    output logic    o_tw_req_valid,
    output tw_req_t o_tw_req,
    input  logic    i_tw_req_ready,
    input  logic    i_tw_done_valid,
    input  logic    i_tw_done_bad_root,
    output logic    o_tw_cancel,

    output logic      o_ld_valid,
    output dma_req_t  o_ld,
    input  logic      i_ld_ready,
    input  logic      i_ld_done_valid,
    input  dma_done_t i_ld_done,

    output logic     o_cmp_valid,
    output cmp_req_t o_cmp,
    input  logic     i_cmp_ready,
    input  logic     i_cmp_done,

    output logic      o_st_valid,
    output dma_req_t  o_st,
    input  logic      i_st_ready,
    input  logic      i_st_read_done,
    input  logic      i_st_done_valid,
    input  dma_done_t i_st_done
);

  localparam int unsigned LO = LOG_ONCHIP;
  localparam int unsigned COLUMN_LOG = LOG_ONCHIP - TILE_LOG_W;
  localparam int unsigned MAX_LOG_N = max_log_n(MODULUS, LOG_ONCHIP);
  localparam int unsigned BATCH_W = MAX_LOG_N > LOG_ONCHIP ? MAX_LOG_N - LOG_ONCHIP + 1 : 2;
  localparam logic [255:0] MONT_ONE = r_mod_p(MODULUS, FIELD_W);
  localparam logic [MAX_LOG_N_LIMIT:0][255:0] NINV = ninv_table(MODULUS, FIELD_W);
  localparam int unsigned LD = 0;
  localparam int unsigned ST = 1;
  localparam logic [AXI_ADDR_W-1:0] TILE_BYTES = AXI_ADDR_W'(SLOT_BYTES << TILE_LOG_W);
  localparam logic [INDEX_W-1:0] TILE_ELEMS = INDEX_W'(1 << TILE_LOG_W);

  typedef enum logic [2:0] {
    FS_IDLE,
    FS_GEOMETRY,
    FS_STRIDE,
    FS_BLOCK,
    FS_RUN,
    FS_CANCEL,
    FS_REPORT
  } fs_state_e;

  typedef logic [BATCH_W-1:0] batch_t;

  // job
  fs_state_e                                    state_r;
  logic        [  JOB_ID_W-1:0]                 slot_r;
  logic                                         forward_r;
  logic        [   LOG_N_W-1:0]                 log_n_r;
  logic        [AXI_ADDR_W-1:0]                 src_r;
  logic        [AXI_ADDR_W-1:0]                 dst_r;
  logic        [    SLOT_W-1:0]                 root_r;
  batch_t                                       batches_r;
  logic        [           1:0]                 pass_r;
  logic        [           1:0]                 last_axis_r;
  logic                                         column_r;
  logic        [   LOG_N_W-1:0]                 log_m_r;
  logic        [   LOG_N_W-1:0]                 pitch_r;

  // batch addresses, one generator each for loads and stores
  logic        [           1:0][AXI_ADDR_W-1:0] addr_r;
  logic        [           1:0][AXI_ADDR_W-1:0] block_addr_r;
  logic        [           1:0][   INDEX_W-1:0] index_r;
  logic        [           1:0][   INDEX_W-1:0] block_index_r;
  logic        [AXI_ADDR_W-1:0]                 block_bytes_r;
  logic        [   INDEX_W-1:0]                 block_elems_r;
  batch_t                                       wrap_mask_r;
  logic        [           1:0]                 advance;
  logic        [           1:0]                 wrap;

  // batch counters of the current pass
  batch_t                                       ld_batch_r;
  batch_t                                       cmp_batch_r;
  batch_t                                       cmp_count_r;
  batch_t                                       st_batch_r;
  batch_t                                       st_count_r;

  // buffer owners
  logic        [           1:0]                 ld_own_r;
  logic        [           1:0]                 data_r;
  logic        [           1:0]                 cmp_own_r;
  logic        [           1:0]                 res_r;
  logic        [           1:0]                 st_own_r;
  logic                                         ld_done_buf_r;
  logic                                         read_buf_r;
  logic                                         cmp_buf_r;
  logic        [           1:0]                 ld_flight_r;
  logic        [           1:0]                 st_flight_r;

  // twiddle tables
  logic        [           1:0]                 tw_next_r;
  logic        [           1:0]                 tw_pass_r;
  logic                                         tw_wait_r;
  logic                                         tw_ok_r;

  // outcome
  logic                                         bad_root_r;
  logic                                         axi_err_r;
  logic                                         abort_r;
  logic                                         drop_r;
  logic                                         complete_r;
  job_status_t                                  axi_status_r;
  logic        [   INDEX_W-1:0]                 nc_index_r;

  logic                                         tw_req_valid_r;
  tw_req_t                                      tw_req_r;
  logic                                         ld_valid_r;
  dma_req_t                                     ld_req_r;
  logic                                         cmp_valid_r;
  cmp_req_t                                     cmp_req_r;
  logic                                         st_valid_r;
  dma_req_t                                     st_req_r;
  logic                                         cancel_r;
  logic                                         result_valid_r;
  job_status_t                                  result_r;

  logic        [           1:0]                 pass_axis;
  logic        [           1:0]                 tw_axis;
  logic                                         tw_column;
  logic        [   LOG_N_W-1:0]                 tw_log_m;
  logic                                         run;
  logic                                         stop_loads;
  logic                                         stop_work;
  logic                                         tables_ok;
  logic                                         ld_free;
  logic                                         ld_go;
  logic                                         ld_fire;
  logic                                         cmp_go;
  logic                                         cmp_fire;
  logic                                         st_go;
  logic                                         st_fire;
  logic                                         tw_go;
  logic                                         tw_fire;
  logic                                         ld_error;
  logic                                         st_error;
  logic                                         ld_nc;
  logic                                         checked;
  logic                                         data_idle;
  logic                                         drained;
  logic                                         last_pass;
  logic                                         pass_done;
  logic                                         finish;
  job_status_t                                  final_status;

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

  function automatic logic [255:0] ninv(input logic [LOG_N_W-1:0] log_n);
    logic [255:0] value;
    value = '0;
    for (int unsigned n = 0; n <= MAX_LOG_N_LIMIT; n++) begin
      if (log_n == LOG_N_W'(n)) value = NINV[n];
    end
    return value;
  endfunction

  // A 64-bit add does not fit the cycle, so the upper half is formed for both carries.
  localparam int unsigned ADDR_HALF_W = AXI_ADDR_W / 2;

  function automatic logic [AXI_ADDR_W-1:0] addr_add(input logic [AXI_ADDR_W-1:0] a,
                                                     input logic [AXI_ADDR_W-1:0] b);
    logic [ADDR_HALF_W:0] low;
    logic [ADDR_HALF_W-1:0] high;
    logic [ADDR_HALF_W-1:0] high_carry;
    low = {1'b0, a[ADDR_HALF_W-1:0]} + {1'b0, b[ADDR_HALF_W-1:0]};
    high = a[AXI_ADDR_W-1:ADDR_HALF_W] + b[AXI_ADDR_W-1:ADDR_HALF_W];
    high_carry = a[AXI_ADDR_W-1:ADDR_HALF_W] + b[AXI_ADDR_W-1:ADDR_HALF_W] + 1'b1;
    return {low[ADDR_HALF_W] ? high_carry : high, low[ADDR_HALF_W-1:0]};
  endfunction

  assign pass_axis = axis_of(forward_r, last_axis_r, pass_r);
  assign tw_axis = axis_of(forward_r, last_axis_r, tw_next_r);
  assign tw_column = tw_axis != last_axis_r;
  assign tw_log_m = log_m_of(log_n_r, last_axis_r, tw_axis);

  // issue conditions
  assign run = state_r == FS_RUN;
  assign stop_loads = bad_root_r || axi_err_r || abort_r;
  assign stop_work = stop_loads || drop_r;
  assign tables_ok = tw_ok_r && !tw_wait_r && tw_pass_r == pass_r;

  // A load may only overwrite a buffer whose compute and store reads are over. Once the job
  // drops its results, loaded data that waits for a compute may be overwritten as well.
  assign ld_free = !ld_own_r[ld_batch_r[0]] && !cmp_own_r[ld_batch_r[0]] &&
      !st_own_r[ld_batch_r[0]] && (drop_r || (!data_r[ld_batch_r[0]] && !res_r[ld_batch_r[0]]));
  assign ld_go = run && !stop_loads && !ld_valid_r && ld_batch_r != batches_r && ld_free;
  assign ld_fire = ld_valid_r && i_ld_ready;

  assign cmp_go = run && !stop_work && !cmp_valid_r && cmp_own_r == '0 &&
      cmp_batch_r != batches_r && data_r[cmp_batch_r[0]] && tables_ok;
  assign cmp_fire = cmp_valid_r && i_cmp_ready;

  assign st_go = run && !stop_work && !st_valid_r && st_batch_r != batches_r &&
      res_r[st_batch_r[0]];
  assign st_fire = st_valid_r && i_st_ready;

  // the next pass's stage tables go into the stage buffer once the last compute is done
  assign tw_go = state_r != FS_IDLE && !stop_work && !tw_req_valid_r && !tw_wait_r &&
      tw_next_r != last_axis_r &&
      (tw_next_r == 2'd0 || (run && tw_next_r == pass_r + 2'd1 && cmp_count_r == batches_r));
  assign tw_fire = tw_req_valid_r && i_tw_req_ready;

  // outcomes
  assign ld_error = i_ld_done_valid && i_ld_done.status.code == ST_AXI_ERROR;
  assign st_error = i_st_done_valid && i_st_done.status.code == ST_AXI_ERROR;
  // later passes read the job's own results, which are canonical
  assign ld_nc = i_ld_done_valid && i_ld_done.status.code == ST_NON_CANONICAL && pass_r == '0;
  assign checked = ld_batch_r == batches_r && ld_own_r == '0;
  assign data_idle = !ld_valid_r && ld_own_r == '0 && !cmp_valid_r && cmp_own_r == '0 &&
      !st_valid_r && st_own_r == '0 && st_flight_r == '0;
  assign drained = data_idle && !tw_req_valid_r && !tw_wait_r;
  assign last_pass = pass_r == last_axis_r - 2'd1;
  assign pass_done = !stop_work && st_count_r == batches_r && data_idle &&
      (last_pass || tw_next_r == pass_r + 2'd2);
  assign finish = run && drained && (stop_loads || (drop_r && checked));

  always_comb begin
    final_status = '0;
    if (bad_root_r) begin
      final_status.code = ST_BAD_ROOT;
    end else if (axi_err_r) begin
      final_status = axi_status_r;
    end else if (complete_r) begin
      final_status.code = ST_DONE;
    end else if (drop_r && checked) begin
      final_status.code  = ST_NON_CANONICAL;
      final_status.index = nc_index_r;
    end else begin
      final_status.code = ST_ABORTED;
    end
  end

  // job and pass sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FS_IDLE;
      pass_r <= '0;
      complete_r <= 1'b0;
      cancel_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= 1'b0;
      case (state_r)
        FS_IDLE: begin
          if (i_start) begin
            state_r <= FS_GEOMETRY;
            pass_r <= '0;
            complete_r <= 1'b0;
          end
        end
        FS_GEOMETRY: state_r <= FS_STRIDE;
        FS_STRIDE: state_r <= FS_BLOCK;
        FS_BLOCK: state_r <= FS_RUN;
        FS_RUN: begin
          // The twiddle stream is cancelled only after the last compute has ended, because the
          // address generator may wait for factors of that compute until then. The cancel is a
          // single-cycle pulse, and the job ends once the twiddle unit is ready again.
          if (finish) begin
            state_r  <= i_tw_req_ready ? FS_REPORT : FS_CANCEL;
            cancel_r <= !i_tw_req_ready;
          end else if (pass_done) begin
            if (last_pass) begin
              state_r <= FS_REPORT;
              complete_r <= 1'b1;
            end else begin
              state_r <= FS_GEOMETRY;
              pass_r  <= pass_r + 2'd1;
            end
          end
        end
        FS_CANCEL: begin
          cancel_r <= 1'b0;
          if (i_tw_req_ready && !cancel_r) begin
            state_r <= FS_REPORT;
          end
        end
        FS_REPORT: begin
          state_r <= FS_IDLE;
          result_valid_r <= 1'b1;
        end
        default: state_r <= FS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == FS_IDLE) begin
      slot_r <= i_slot;
      forward_r <= i_forward;
      log_n_r <= i_log_n;
      last_axis_r <= i_log_n > LOG_N_W'(2 * LO - 3) ? 2'd3 : 2'd2;
      src_r <= i_src;
      dst_r <= i_dst;
      root_r <= i_root;
      batches_r <= batch_t'(1) << (i_log_n - LOG_N_W'(LO));
    end
    if (state_r == FS_GEOMETRY) begin
      column_r <= pass_axis != last_axis_r;
      log_m_r  <= log_m_of(log_n_r, last_axis_r, pass_axis);
      pitch_r  <= pass_axis != last_axis_r ? pitch_of(log_n_r, pass_axis) : '0;
    end
    // column batches move to the next block after 2^(pitch-3) batches, row batches every batch
    if (state_r == FS_STRIDE) begin
      wrap_mask_r <= column_r ? ~(~batch_t'(0) << (pitch_r - LOG_N_W'(TILE_LOG_W))) : '0;
      block_bytes_r <= AXI_ADDR_W'(SLOT_BYTES) <<
          (column_r ? pitch_r + LOG_N_W'(COLUMN_LOG) : LOG_N_W'(LO));
      block_elems_r <= INDEX_W'(1) << (column_r ? pitch_r + LOG_N_W'(COLUMN_LOG) : LOG_N_W'(LO));
    end
    if (state_r == FS_REPORT) result_r <= final_status;
  end

  // running batch addresses, one add per register and cycle
  assign advance  = {st_go, ld_go};
  assign wrap[LD] = (ld_batch_r & wrap_mask_r) == wrap_mask_r;
  assign wrap[ST] = (st_batch_r & wrap_mask_r) == wrap_mask_r;

  for (genvar channel = 0; channel < 2; channel++) begin : g_address
    always_ff @(posedge i_clk) begin
      if (state_r == FS_STRIDE) begin
        addr_r[channel]  <= channel == LD && pass_r == '0 ? src_r : dst_r;
        index_r[channel] <= '0;
      end else if (state_r == FS_BLOCK) begin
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

  // batches and buffer owners
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_batch_r <= '0;
      cmp_batch_r <= '0;
      cmp_count_r <= '0;
      st_batch_r <= '0;
      st_count_r <= '0;
      ld_own_r <= '0;
      data_r <= '0;
      cmp_own_r <= '0;
      res_r <= '0;
      st_own_r <= '0;
      ld_done_buf_r <= 1'b0;
      read_buf_r <= 1'b0;
      ld_flight_r <= '0;
      st_flight_r <= '0;
    end else begin
      if (state_r == FS_GEOMETRY) begin
        ld_batch_r  <= '0;
        cmp_batch_r <= '0;
        cmp_count_r <= '0;
        st_batch_r  <= '0;
        st_count_r  <= '0;
      end
      if (i_start && state_r == FS_IDLE) begin
        data_r <= '0;
        res_r <= '0;
        ld_done_buf_r <= 1'b0;
        read_buf_r <= 1'b0;
      end

      if (ld_go) begin
        ld_batch_r <= ld_batch_r + 1'b1;
        ld_own_r[ld_batch_r[0]] <= 1'b1;
        data_r[ld_batch_r[0]] <= 1'b0;
        res_r[ld_batch_r[0]] <= 1'b0;
      end
      if (i_ld_done_valid) begin
        ld_own_r[ld_done_buf_r] <= 1'b0;
        data_r[ld_done_buf_r] <= i_ld_done.status.code == ST_DONE;
        ld_done_buf_r <= !ld_done_buf_r;
      end
      ld_flight_r <= ld_flight_r + 2'(ld_fire) - 2'(i_ld_done_valid);

      if (cmp_go) begin
        cmp_batch_r <= cmp_batch_r + 1'b1;
        cmp_own_r[cmp_batch_r[0]] <= 1'b1;
        data_r[cmp_batch_r[0]] <= 1'b0;
      end
      if (i_cmp_done) begin
        cmp_count_r <= cmp_count_r + 1'b1;
        cmp_own_r[cmp_buf_r] <= 1'b0;
        res_r[cmp_buf_r] <= 1'b1;
      end

      if (st_go) begin
        st_batch_r <= st_batch_r + 1'b1;
        st_own_r[st_batch_r[0]] <= 1'b1;
        res_r[st_batch_r[0]] <= 1'b0;
      end
      if (i_st_read_done) begin
        st_own_r[read_buf_r] <= 1'b0;
        read_buf_r <= !read_buf_r;
      end
      if (i_st_done_valid) st_count_r <= st_count_r + 1'b1;
      st_flight_r <= st_flight_r + 2'(st_fire) - 2'(i_st_done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_go) cmp_buf_r <= cmp_batch_r[0];
  end

  // twiddle requests and outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_next_r <= '0;
      tw_wait_r <= 1'b0;
      tw_ok_r <= 1'b0;
      bad_root_r <= 1'b0;
      axi_err_r <= 1'b0;
      abort_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      if (i_start && state_r == FS_IDLE) begin
        tw_next_r <= '0;
        tw_ok_r <= 1'b0;
        bad_root_r <= 1'b0;
        axi_err_r <= 1'b0;
        abort_r <= i_abort;
        drop_r <= 1'b0;
      end else if (state_r != FS_IDLE && i_abort) begin
        abort_r <= 1'b1;
      end
      if (tw_go) begin
        tw_next_r <= tw_next_r + 2'd1;
        tw_wait_r <= 1'b1;
        tw_ok_r   <= 1'b0;
      end
      // later passes repeat the same root check, so only the first pass decides it
      if (i_tw_done_valid) begin
        tw_wait_r <= 1'b0;
        tw_ok_r   <= !(i_tw_done_bad_root && tw_pass_r == '0);
        if (i_tw_done_bad_root && tw_pass_r == '0) bad_root_r <= 1'b1;
      end
      if (ld_error || st_error) axi_err_r <= 1'b1;
      if (ld_nc) drop_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tw_go) tw_pass_r <= tw_next_r;
    if (ld_error && !axi_err_r) axi_status_r <= i_ld_done.status;
    else if (st_error && !axi_err_r) axi_status_r <= i_st_done.status;
    if (ld_nc && (!drop_r || i_ld_done.status.index < nc_index_r)) begin
      nc_index_r <= i_ld_done.status.index;
    end
  end

  // request registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_req_valid_r <= 1'b0;
      ld_valid_r <= 1'b0;
      cmp_valid_r <= 1'b0;
      st_valid_r <= 1'b0;
    end else begin
      if (tw_go) tw_req_valid_r <= 1'b1;
      else if (tw_fire) tw_req_valid_r <= 1'b0;
      if (ld_go) ld_valid_r <= 1'b1;
      else if (ld_fire) ld_valid_r <= 1'b0;
      if (cmp_go) cmp_valid_r <= 1'b1;
      else if (cmp_fire) cmp_valid_r <= 1'b0;
      if (st_go) st_valid_r <= 1'b1;
      else if (st_fire) st_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tw_go) begin
      tw_req_r <= '0;
      tw_req_r.slot <= slot_r;
      tw_req_r.root <= root_r;
      tw_req_r.log_n <= tw_log_m;
      tw_req_r.pre_squares <= log_n_r - tw_log_m;
      tw_req_r.stage_buf <= 1'b0;
      tw_req_r.factor_buf <= 1'b1;
      tw_req_r.factor_start <= !forward_r && tw_axis == 2'd1 ? ninv(log_n_r) : MONT_ONE;
      if (tw_column) begin
        tw_req_r.stream_en <= 1'b1;
        tw_req_r.stream_squares <= LOG_N_W'(COLUMN_LOG) * LOG_N_W'(tw_axis - 2'd1);
        tw_req_r.stream_log_wrap <= pitch_of(log_n_r, tw_axis) - LOG_N_W'(TILE_LOG_W);
        tw_req_r.stream_log_batches <= log_n_r - LOG_N_W'(LO);
      end
    end
    if (ld_go) begin
      ld_req_r.slot <= slot_r;
      ld_req_r.addr <= addr_r[LD];
      ld_req_r.log_n <= LOG_N_W'(LO);
      ld_req_r.buf_sel <= ld_batch_r[0];
      ld_req_r.to_twiddle <= 1'b0;
      ld_req_r.bitrev <= 1'b0;
      ld_req_r.tile <= column_r;
      ld_req_r.log_rows <= column_r ? LOG_N_W'(COLUMN_LOG) : '0;
      ld_req_r.log_pitch <= pitch_r;
      ld_req_r.index_base <= index_r[LD];
    end
    if (cmp_go) begin
      cmp_req_r <= '0;
      cmp_req_r.slot <= slot_r;
      cmp_req_r.buf_sel <= cmp_batch_r[0];
      cmp_req_r.log_n <= LOG_N_W'(LO);
      cmp_req_r.log_m <= log_m_r;
      cmp_req_r.dif <= forward_r;
      cmp_req_r.pre_scale <= column_r && !forward_r;
      cmp_req_r.post_scale <= column_r && forward_r;
      cmp_req_r.scale_table <= column_r;
      cmp_req_r.stage_buf <= 1'b0;
      cmp_req_r.factor_buf <= 1'b1;
      cmp_req_r.factor_wait <= column_r;
    end
    if (st_go) begin
      st_req_r.slot <= slot_r;
      st_req_r.addr <= addr_r[ST];
      st_req_r.log_n <= LOG_N_W'(LO);
      st_req_r.buf_sel <= st_batch_r[0];
      st_req_r.to_twiddle <= 1'b0;
      st_req_r.bitrev <= 1'b0;
      st_req_r.tile <= column_r;
      st_req_r.log_rows <= column_r ? LOG_N_W'(COLUMN_LOG) : '0;
      st_req_r.log_pitch <= pitch_r;
      st_req_r.index_base <= index_r[ST];
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_tw_req_valid = tw_req_valid_r;
  assign o_tw_req = tw_req_r;
  assign o_tw_cancel = cancel_r;
  assign o_ld_valid = ld_valid_r;
  assign o_ld = ld_req_r;
  assign o_cmp_valid = cmp_valid_r;
  assign o_cmp = cmp_req_r;
  assign o_st_valid = st_valid_r;
  assign o_st = st_req_r;

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == FS_IDLE && i_log_n > LOG_N_W'(LO) &&
      i_log_n <= LOG_N_W'(MAX_LOG_N));

  a_tw_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tw_req_valid && !i_tw_req_ready |=> o_tw_req_valid && $stable(
      o_tw_req
  ));

  a_ld_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ld_valid && !i_ld_ready |=> o_ld_valid && $stable(
      o_ld
  ));

  a_cmp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmp_valid && !i_cmp_ready |=> o_cmp_valid && $stable(
      o_cmp
  ));

  a_st_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_valid && !i_st_ready |=> o_st_valid && $stable(
      o_st
  ));

  a_load_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_go |-> !ld_own_r[ld_batch_r[0]] && !cmp_own_r[ld_batch_r[0]] &&
      !st_own_r[ld_batch_r[0]]);

  a_compute_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_go |-> data_r[cmp_batch_r[0]] && !ld_own_r[cmp_batch_r[0]] && tables_ok);

  a_store_after_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_go |-> res_r[st_batch_r[0]] && !cmp_own_r[st_batch_r[0]]);

  a_pass_after_stores :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_go && ld_batch_r == '0 |-> st_flight_r == '0 && !st_valid_r && st_own_r == '0);

  a_cancel_after_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tw_cancel |-> cmp_own_r == '0 && !cmp_valid_r && !tw_req_valid_r && !tw_wait_r);

  a_cancel_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tw_cancel |=> !o_tw_cancel);

  a_tw_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_done_valid |-> tw_wait_r && !tw_req_valid_r);

  a_ld_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ld_done_valid |-> ld_flight_r != '0 && ld_own_r[ld_done_buf_r]);

  a_cmp_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmp_done |-> cmp_own_r[cmp_buf_r] && !cmp_valid_r);

  a_read_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_read_done |-> st_own_r[read_buf_r] && !(st_valid_r && st_req_r.buf_sel == read_buf_r));

  a_st_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_st_done_valid |-> st_flight_r != '0);

  a_done_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ld_done_valid |-> i_ld_done.slot == slot_r) and
      (i_st_done_valid |-> i_st_done.slot == slot_r));

endmodule
