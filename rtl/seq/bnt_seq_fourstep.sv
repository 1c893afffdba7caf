module bnt_seq_fourstep
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_start,
    input logic    [  JOB_ID_W-1:0] i_slot,
    input opcode_e                  i_opcode,
    input logic                     i_coset,
    input logic                     i_layout,
    input logic    [   LOG_N_W-1:0] i_log_n,
    input logic    [AXI_ADDR_W-1:0] i_src,
    input logic    [AXI_ADDR_W-1:0] i_dst,
    input logic    [AXI_ADDR_W-1:0] i_src2,
    input logic    [    SLOT_W-1:0] i_root,
    input logic    [    SLOT_W-1:0] i_coset_gen,
    input logic                     i_abort,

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

  localparam int unsigned MAX_LOG_N = max_log_n(MODULUS, LOG_ONCHIP);
  localparam int unsigned BATCH_W = MAX_LOG_N > LOG_ONCHIP ? MAX_LOG_N - LOG_ONCHIP + 1 : 2;
  localparam logic [MAX_LOG_N_LIMIT:0][255:0] NINV = ninv_table(MODULUS, FIELD_W);

  typedef enum logic [3:0] {
    FS_IDLE,
    FS_ROOT,
    FS_GEOMETRY,
    FS_STRIDE,
    FS_BLOCK,
    FS_RUN,
    FS_REVERSE,
    FS_CANCEL,
    FS_REPORT
  } fs_state_e;

  typedef logic [BATCH_W-1:0] batch_t;

  // job
  fs_state_e                    state_r;
  logic        [  JOB_ID_W-1:0] slot_r;
  logic                         forward_r;
  logic                         pointwise_r;
  logic                         coset_r;
  logic                         reverse_first_r;
  logic                         reverse_last_r;
  logic        [   LOG_N_W-1:0] log_n_r;
  logic        [AXI_ADDR_W-1:0] src_r;
  logic        [AXI_ADDR_W-1:0] dst_r;
  logic        [AXI_ADDR_W-1:0] src2_r;
  logic        [    SLOT_W-1:0] root_r;
  logic        [    SLOT_W-1:0] gen_r;
  logic        [    SLOT_W-1:0] ninv_r;
  batch_t                       batches_r;
  logic        [           1:0] pass_r;
  logic        [           1:0] last_axis_r;

  // batches of the current pass
  batch_t                       ld_batch;
  logic                         cmp_buf;
  batch_t                       st_batch;
  logic                         ld_valid;
  logic                         ld_second;
  logic                         cmp_valid;
  logic                         st_valid;
  logic                         computed;
  logic                         stored;
  logic                         cmp_idle;

  // twiddle tables
  logic        [           1:0] tw_next_r;
  logic        [           1:0] tw_pass_r;
  logic                         tw_wait_r;
  logic                         tw_ok_r;

  // outcome
  logic                         bad_root_r;
  logic                         axi_err_r;
  logic                         abort_r;
  logic                         drop_r;
  logic                         complete_r;
  job_status_t                  axi_status_r;
  logic        [   INDEX_W-1:0] nc_index_r;
  logic                         rev_nc_r;
  logic        [   INDEX_W-1:0] rev_index_r;

  logic                         tw_req_valid_r;
  tw_req_t                      tw_req;
  dma_req_t                     ld_req;
  cmp_req_t                     cmp_req;
  dma_req_t                     st_req;
  logic                         cancel_r;
  logic                         result_valid_r;
  job_status_t                  result_r;

  // bit-reversal pass
  logic                         rev_start_r;
  logic                         reversing;
  logic                         rev_busy;
  logic                         rev_done;
  job_status_t                  rev_status;
  logic                         rev_ld_valid;
  dma_req_t                     rev_ld;
  logic                         rev_st_valid;
  dma_req_t                     rev_st;
  logic                         ld_done_valid;
  logic                         st_read_done;
  logic                         st_done_valid;

  logic                         run;
  logic                         stop_loads;
  logic                         stop_work;
  logic                         tables_ok;
  logic                         ld_go;
  logic                         cmp_go;
  logic                         st_go;
  logic                         tw_go;
  logic                         tw_fire;
  logic                         ld_error;
  logic                         st_error;
  logic                         keep_ld_error;
  logic                         keep_st_error;
  logic                         ld_nc;
  logic                         checked;
  logic                         data_idle;
  logic                         drained;
  logic                         last_pass;
  logic                         pass_done;
  logic                         finish;
  logic                         ending;
  logic                         root_ok;
  job_status_t                  final_status;

  function automatic logic [255:0] ninv(input logic [LOG_N_W-1:0] log_n);
    logic [255:0] value;
    value = '0;
    for (int unsigned n = 0; n <= MAX_LOG_N_LIMIT; n++) begin
      if (log_n == LOG_N_W'(n)) value = NINV[n];
    end
    return value;
  endfunction

  // issue conditions
  assign run = state_r == FS_RUN;
  assign stop_loads = bad_root_r || axi_err_r || abort_r;
  assign stop_work = stop_loads || drop_r;
  assign tables_ok = tw_ok_r && !tw_wait_r && tw_pass_r == pass_r;

  // the next pass's stage tables go into the stage buffer once the last compute is done
  assign tw_go = state_r != FS_IDLE && !pointwise_r && !stop_work && !tw_req_valid_r &&
      !tw_wait_r && tw_next_r != last_axis_r &&
      (tw_next_r == 2'd0 || (run && tw_next_r == pass_r + 2'd1 && computed));
  assign tw_fire = tw_req_valid_r && i_tw_req_ready;

  // done events go to the bit-reversal pass while it runs
  assign reversing = state_r == FS_REVERSE;
  assign ld_done_valid = i_ld_done_valid && !reversing;
  assign st_read_done = i_st_read_done && !reversing;
  assign st_done_valid = i_st_done_valid && !reversing;

  // outcomes
  assign ld_error = ld_done_valid && i_ld_done.status.code == ST_AXI_ERROR;
  assign st_error = st_done_valid && i_st_done.status.code == ST_AXI_ERROR;

  // the error whose response arrived first wins over one that completed first
  assign keep_ld_error = ld_error && (i_ld_done.first_error ||
      (!axi_err_r && !(st_error && i_st_done.first_error)));
  assign keep_st_error = st_error && !keep_ld_error && (i_st_done.first_error || !axi_err_r);

  // Only the pass that reads the source checks it. Later passes, and the first pass after a
  // bit-reversal pass, read the job's own results.
  assign ld_nc = ld_done_valid && i_ld_done.status.code == ST_NON_CANONICAL && pass_r == '0 &&
      !reverse_first_r;

  // pass and job end
  assign drained = data_idle && !tw_req_valid_r && !tw_wait_r;
  assign last_pass = pass_r == last_axis_r - 2'd1;
  assign pass_done = !stop_work && stored && data_idle && (last_pass || tw_next_r == pass_r + 2'd2);
  assign finish = run && drained && (stop_loads || (drop_r && checked));
  assign root_ok = tw_ok_r && !tw_wait_r && tw_next_r != '0;
  assign ending = (state_r == FS_ROOT && stop_loads && drained) ||
      (reversing && rev_done && (stop_loads || rev_status.code != ST_DONE));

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
    end else if (rev_nc_r && !abort_r) begin
      final_status.code  = ST_NON_CANONICAL;
      final_status.index = rev_index_r;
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
      rev_start_r <= 1'b0;
    end else begin
      result_valid_r <= 1'b0;
      rev_start_r <= 1'b0;
      case (state_r)
        FS_IDLE: begin
          if (i_start) begin
            state_r <= i_opcode == OP_INVERSE && !i_layout ? FS_ROOT : FS_GEOMETRY;
            pass_r <= '0;
            complete_r <= 1'b0;
          end
        end
        // an inverse job reorders its source only after the root check has passed
        FS_ROOT: begin
          if (ending) begin
            state_r  <= i_tw_req_ready ? FS_REPORT : FS_CANCEL;
            cancel_r <= !i_tw_req_ready;
          end else if (!stop_loads && root_ok) begin
            state_r <= FS_REVERSE;
            rev_start_r <= 1'b1;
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
            if (last_pass && reverse_last_r) begin
              state_r <= FS_REVERSE;
              rev_start_r <= 1'b1;
            end else if (last_pass) begin
              state_r <= FS_REPORT;
              complete_r <= 1'b1;
            end else begin
              state_r <= FS_GEOMETRY;
              pass_r  <= pass_r + 2'd1;
            end
          end
        end
        FS_REVERSE: begin
          if (ending) begin
            state_r  <= i_tw_req_ready ? FS_REPORT : FS_CANCEL;
            cancel_r <= !i_tw_req_ready;
          end else if (rev_done && reverse_first_r) begin
            state_r <= FS_GEOMETRY;
          end else if (rev_done) begin
            state_r <= FS_REPORT;
            complete_r <= 1'b1;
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

  // job mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_r <= 1'b0;
      pointwise_r <= 1'b0;
      coset_r <= 1'b0;
      reverse_first_r <= 1'b0;
      reverse_last_r <= 1'b0;
      log_n_r <= '0;
      last_axis_r <= '0;
      batches_r <= '0;
    end else if (i_start && state_r == FS_IDLE) begin
      forward_r <= i_opcode == OP_FORWARD;
      pointwise_r <= i_opcode == OP_POINTWISE;
      coset_r <= i_coset && i_opcode != OP_POINTWISE;
      reverse_first_r <= i_opcode == OP_INVERSE && !i_layout;
      reverse_last_r <= i_opcode == OP_FORWARD && !i_layout;
      log_n_r <= i_log_n;
      last_axis_r <= i_opcode == OP_POINTWISE ? 2'd1 :
          i_log_n > LOG_N_W'(2 * LOG_ONCHIP - 3) ? 2'd3 : 2'd2;
      batches_r <= batch_t'(1) << (i_log_n - LOG_N_W'(LOG_ONCHIP));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == FS_IDLE) begin
      slot_r <= i_slot;
      src_r  <= i_src;
      dst_r  <= i_dst;
      src2_r <= i_src2;
      root_r <= i_root;
      gen_r  <= i_coset_gen;
      ninv_r <= ninv(i_log_n);
    end
    if (state_r == FS_REPORT) result_r <= final_status;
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
      rev_nc_r <= 1'b0;
    end else begin
      if (i_start && state_r == FS_IDLE) begin
        tw_next_r <= '0;
        // pointwise jobs build no tables
        tw_ok_r <= i_opcode == OP_POINTWISE;
        bad_root_r <= 1'b0;
        axi_err_r <= 1'b0;
        abort_r <= i_abort;
        drop_r <= 1'b0;
        rev_nc_r <= 1'b0;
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
      if (reversing && rev_done && rev_status.code == ST_AXI_ERROR) axi_err_r <= 1'b1;
      if (reversing && rev_done && rev_status.code == ST_NON_CANONICAL) rev_nc_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_pass_r <= '0;
    end else begin
      if (i_start && state_r == FS_IDLE) tw_pass_r <= '0;
      else if (tw_go) tw_pass_r <= tw_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep_ld_error) axi_status_r <= i_ld_done.status;
    else if (keep_st_error) axi_status_r <= i_st_done.status;
    else if (reversing && rev_done && !axi_err_r) axi_status_r <= rev_status;
    if (reversing && rev_done) rev_index_r <= rev_status.index;
    if (ld_nc && (!drop_r || i_ld_done.status.index < nc_index_r)) begin
      nc_index_r <= i_ld_done.status.index;
    end
  end

  // twiddle request valid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tw_req_valid_r <= 1'b0;
    end else begin
      if (tw_go) tw_req_valid_r <= 1'b1;
      else if (tw_fire) tw_req_valid_r <= 1'b0;
    end
  end

  // outputs
  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_tw_req_valid = tw_req_valid_r;
  assign o_tw_req = tw_req;
  assign o_tw_cancel = cancel_r;
  assign o_ld_valid = reversing ? rev_ld_valid : ld_valid;
  assign o_ld = reversing ? rev_ld : ld_req;
  assign o_cmp_valid = cmp_valid;
  assign o_cmp = cmp_req;
  assign o_st_valid = reversing ? rev_st_valid : st_valid;
  assign o_st = reversing ? rev_st : st_req;

  // batches and buffer owners
  bnt_seq_fourstep_batches #(
      .BATCH_W(BATCH_W)
  ) u_batches (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_start    (i_start && state_r == FS_IDLE),
      .i_pass_start   (state_r == FS_GEOMETRY),
      .i_pointwise    (pointwise_r),
      .i_batches      (batches_r),
      .i_run          (run),
      .i_stop_loads   (stop_loads),
      .i_stop_work    (stop_work),
      .i_drop         (drop_r),
      .i_tables_ok    (tables_ok),
      .o_ld_go        (ld_go),
      .o_ld_valid     (ld_valid),
      .o_ld_second    (ld_second),
      .o_ld_batch     (ld_batch),
      .i_ld_ready     (i_ld_ready),
      .i_ld_done_valid(ld_done_valid),
      .i_ld_done_code (i_ld_done.status.code),
      .o_cmp_go       (cmp_go),
      .o_cmp_valid    (cmp_valid),
      .o_cmp_buf      (cmp_buf),
      .i_cmp_ready    (i_cmp_ready),
      .i_cmp_done     (i_cmp_done),
      .o_st_go        (st_go),
      .o_st_valid     (st_valid),
      .o_st_batch     (st_batch),
      .i_st_ready     (i_st_ready),
      .i_st_buf       (st_req.buf_sel),
      .i_st_read_done (st_read_done),
      .i_st_done_valid(st_done_valid),
      .o_computed     (computed),
      .o_stored       (stored),
      .o_checked      (checked),
      .o_cmp_idle     (cmp_idle),
      .o_idle         (data_idle)
  );

  // request fields
  bnt_seq_fourstep_req #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS),
      .BATCH_W   (BATCH_W)
  ) u_req (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_slot         (slot_r),
      .i_forward      (forward_r),
      .i_pointwise    (pointwise_r),
      .i_coset        (coset_r),
      .i_reverse_first(reverse_first_r),
      .i_log_n        (log_n_r),
      .i_last_axis    (last_axis_r),
      .i_src          (src_r),
      .i_dst          (dst_r),
      .i_src2         (src2_r),
      .i_root         (root_r),
      .i_coset_gen    (gen_r),
      .i_ninv         (ninv_r),
      .i_geometry     (state_r == FS_GEOMETRY),
      .i_stride       (state_r == FS_STRIDE),
      .i_block        (state_r == FS_BLOCK),
      .i_pass         (pass_r),
      .i_tw_pass      (tw_next_r),
      .i_tw_go        (tw_go),
      .i_ld_go        (ld_go),
      .i_ld_second    (ld_valid && i_ld_ready && ld_second),
      .i_cmp_go       (cmp_go),
      .i_st_go        (st_go),
      .i_ld_batch     (ld_batch),
      .i_cmp_buf      (cmp_buf),
      .i_st_batch     (st_batch),
      .o_tw_req       (tw_req),
      .o_ld           (ld_req),
      .o_cmp          (cmp_req),
      .o_st           (st_req)
  );

  // bit-reversal pass, forward after the last pass in place, inverse before the first pass
  bnt_seq_bitrev #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .MAX_LOG_N (MAX_LOG_N)
  ) u_bitrev (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (rev_start_r),
      .i_slot         (slot_r),
      .i_log_n        (log_n_r),
      .i_src          (reverse_first_r ? src_r : dst_r),
      .i_dst          (dst_r),
      .i_check        (reverse_first_r),
      .i_stop         (stop_loads),
      .o_busy         (rev_busy),
      .o_done         (rev_done),
      .o_status       (rev_status),
      .o_ld_valid     (rev_ld_valid),
      .o_ld           (rev_ld),
      .i_ld_ready     (i_ld_ready && reversing),
      .i_ld_done_valid(i_ld_done_valid && reversing),
      .i_ld_done      (i_ld_done),
      .o_st_valid     (rev_st_valid),
      .o_st           (rev_st),
      .i_st_ready     (i_st_ready && reversing),
      .i_st_read_done (i_st_read_done && reversing),
      .i_st_done_valid(i_st_done_valid && reversing),
      .i_st_done      (i_st_done)
  );

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == FS_IDLE && i_log_n > LOG_N_W'(LOG_ONCHIP) &&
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

  a_cancel_after_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tw_cancel |-> cmp_idle && !tw_req_valid_r && !tw_wait_r);

  a_cancel_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tw_cancel |=> !o_tw_cancel);

  a_tw_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tw_done_valid |-> tw_wait_r && !tw_req_valid_r);

  a_done_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ld_done_valid |-> i_ld_done.slot == slot_r) and
      (i_st_done_valid |-> i_st_done.slot == slot_r));

  a_pointwise_no_tables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pointwise_r && state_r != FS_IDLE |-> !tw_req_valid_r && !tw_wait_r);

  a_second_load_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_second |-> !o_ld.to_twiddle);

  a_reverse_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reversing |-> data_idle && !cmp_valid && !tw_req_valid_r);

  a_reverse_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rev_start_r |-> !rev_busy && (reverse_last_r ? complete_r == 1'b0 && last_pass :
      reverse_first_r && tw_ok_r && !bad_root_r && pass_r == '0));

  a_reverse_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reversing |-> !rev_busy && !rev_ld_valid && !rev_st_valid && !rev_done);

  a_reverse_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reversing |-> reverse_first_r || reverse_last_r);

endmodule
