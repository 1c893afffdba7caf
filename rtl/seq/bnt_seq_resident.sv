module bnt_seq_resident
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_accept,
    input  job_t i_job,
    output logic o_free,
    output logic o_idle,
    input  logic i_abort,
    input  logic i_fs_active,

    output logic                       o_report_valid,
    output logic        [JOB_ID_W-1:0] o_report_slot,
    output job_status_t                o_report,

    output logic    o_tw_req_valid,
    output tw_req_t o_tw_req,
    input  logic    i_tw_req_ready,

    input logic                i_tw_done_valid,
    input logic [JOB_ID_W-1:0] i_tw_done_slot,
    input logic                i_tw_done_bad_root,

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
    // a resident job has one store, so its first error mark is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  dma_done_t i_st_done
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned BUFS = 2;
  localparam int unsigned ORDER_W = JOB_ID_W + 1;
  localparam logic [255:0] MONT_ONE = r_mod_p(MODULUS, FIELD_W);
  localparam logic [MAX_LOG_N_LIMIT:0][255:0] NINV = ninv_table(MODULUS, FIELD_W);
  localparam int unsigned SIZE_W = $clog2(LOG_ONCHIP + 1);

  // per-slot job fields kept after the hand-off
  typedef struct packed {
    opcode_e               opcode;
    logic                  coset;
    logic                  layout;
    logic [LOG_N_W-1:0]    log_n;
    logic [AXI_ADDR_W-1:0] src;
    logic [AXI_ADDR_W-1:0] dst;
    logic [AXI_ADDR_W-1:0] src2;
  } slot_job_t;

  typedef logic [JOB_SLOTS-1:0] slot_mask_t;

  slot_job_t   [JOB_SLOTS-1:0]               job_r;
  slot_mask_t  [JOB_SLOTS-1:0]               wait_load_r;
  slot_mask_t  [JOB_SLOTS-1:0]               wait_store_r;
  job_status_t [JOB_SLOTS-1:0]               status_r;
  job_status_t [JOB_SLOTS-1:0]               result_r;
  logic        [JOB_SLOTS-1:0][         1:0] ld_left_r;
  logic        [JOB_SLOTS-1:0]               sp_buf_r;
  slot_mask_t                                active_r;
  slot_mask_t                                claimed_r;
  slot_mask_t                                tw_done_r;
  slot_mask_t                                bad_root_r;
  slot_mask_t                                ld_issued_r;
  slot_mask_t                                cmp_done_r;
  slot_mask_t                                st_issued_r;
  slot_mask_t                                failed_r;
  slot_mask_t                                finish_r;
  slot_mask_t                                writes_done_r;

  // job order and phase pointers
  logic        [JOB_SLOTS-1:0][JOB_ID_W-1:0] order_r;
  logic        [  ORDER_W-1:0]               wr_ptr_r;
  logic        [  ORDER_W-1:0]               ld_ptr_r;
  logic        [  ORDER_W-1:0]               cmp_ptr_r;
  logic        [  ORDER_W-1:0]               st_ptr_r;

  // buffer ownership
  logic        [     BUFS-1:0]               tw_busy_r;
  logic        [     BUFS-1:0][JOB_ID_W-1:0] tw_owner_r;
  logic        [JOB_SLOTS-1:0]               stage_buf_r;
  logic        [JOB_SLOTS-1:0]               factor_buf_r;
  logic        [     BUFS-1:0]               sp_busy_r;
  logic                                      next_sp_r;

  // claim stage
  logic                                      claim_valid_r;
  logic        [ JOB_ID_W-1:0]               claim_slot_r;
  opcode_e                                   claim_opcode_r;
  logic                                      claim_coset_r;
  logic                                      claim_layout_r;
  logic        [  LOG_N_W-1:0]               claim_log_n_r;
  logic        [   SLOT_W-1:0]               claim_root_r;
  logic        [   SLOT_W-1:0]               claim_gen_r;

  logic                                      tw_req_valid_r;
  tw_req_t                                   tw_req_r;
  logic                                      ld_valid_r;
  logic                                      ld_second_r;
  dma_req_t                                  ld_req_r;
  logic                                      cmp_valid_r;
  logic                                      cmp_busy_r;
  logic        [ JOB_ID_W-1:0]               cmp_slot_r;
  cmp_req_t                                  cmp_req_r;
  logic                                      st_valid_r;
  dma_req_t                                  st_req_r;
  logic        [     BUFS-1:0]               read_queue_r;
  logic                                      read_head_r;
  logic        [          1:0]               read_count_r;

  logic                                      abort_r;
  logic                                      flushed_r;

  logic                                      tw_done_valid;
  logic                                      ld_done_valid;
  logic                                      cmp_done;
  logic                                      st_read_done;
  logic                                      st_done_valid;
  logic                                      claim_go;
  logic                                      claim_coset_job;
  logic                                      claim_pointwise;
  logic                                      tw_two_free;
  logic                                      tw_any_free;
  logic                                      tw_first_free;
  logic                                      tw_fire;
  logic        [ JOB_ID_W-1:0]               ld_slot;
  logic                                      ld_go;
  logic                                      ld_fire;
  logic        [ JOB_ID_W-1:0]               cmp_slot;
  logic                                      cmp_ready_slot;
  logic                                      cmp_error;
  logic                                      error_finish;
  logic                                      cmp_go;
  logic                                      cmp_fire;
  logic        [ JOB_ID_W-1:0]               st_slot;
  logic                                      st_skip;
  logic                                      st_go;
  logic                                      st_fire;
  logic        [ JOB_ID_W-1:0]               done_slot;
  logic                                      busy;
  logic                                      flush;
  logic                                      report;
  logic        [ JOB_ID_W-1:0]               report_slot;
  job_status_t                               error_status;
  job_status_t                               merged_status;
  slot_mask_t                                tw_pending;
  slot_mask_t                                ld_pending;
  slot_mask_t                                st_pending;

  // slot and buffer state for acceptance
  assign o_idle = active_r == '0 && !cmp_busy_r && tw_busy_r == '0 && sp_busy_r == '0 &&
      read_count_r == '0;
  always_comb begin
    o_free = !slot_queued(i_job.slot) && !claim_valid_r && !abort_r && !active_r[i_job.slot];
  end

  // done events belong to the four-step job while it runs
  assign tw_done_valid = i_tw_done_valid && !i_fs_active;
  assign ld_done_valid = i_ld_done_valid && !i_fs_active;
  assign cmp_done = i_cmp_done && !i_fs_active;
  assign st_read_done = i_st_read_done && !i_fs_active;
  assign st_done_valid = i_st_done_valid && !i_fs_active;

  // twiddle buffer claims, strictly in job order and all at once
  assign claim_pointwise = claim_opcode_r == OP_POINTWISE;
  assign claim_coset_job = claim_coset_r && !claim_pointwise;
  assign tw_two_free = tw_busy_r == '0;
  assign tw_any_free = tw_busy_r != '1;
  assign tw_first_free = tw_busy_r[0];
  assign claim_go = claim_valid_r && !tw_req_valid_r && !abort_r &&
      (claim_coset_job ? tw_two_free : tw_any_free);
  assign tw_fire = tw_req_valid_r && i_tw_req_ready;

  // loads in job order
  assign ld_slot = order_r[ld_ptr_r[JOB_ID_W-1:0]];
  assign ld_go = ld_ptr_r != wr_ptr_r && claimed_r[ld_slot] && !ld_valid_r && !abort_r &&
      !sp_busy_r[next_sp_r] && (wait_load_r[ld_slot] & ~writes_done_r) == '0;
  assign ld_fire = ld_valid_r && i_ld_ready;

  // compute, or finish early when the table build or the load failed
  assign cmp_slot = order_r[cmp_ptr_r[JOB_ID_W-1:0]];
  assign cmp_ready_slot = cmp_ptr_r != ld_ptr_r && tw_done_r[cmp_slot] &&
      ld_issued_r[cmp_slot] && ld_left_r[cmp_slot] == 0;
  assign cmp_error = bad_root_r[cmp_slot] || status_r[cmp_slot].code != ST_DONE;
  assign error_finish = cmp_ready_slot && cmp_error && !failed_r[cmp_slot] && !flush;
  assign cmp_go = cmp_ready_slot && !cmp_error && !cmp_busy_r && !cmp_valid_r && !abort_r;
  assign cmp_fire = cmp_valid_r && i_cmp_ready;

  // stores in job order
  assign st_slot = order_r[st_ptr_r[JOB_ID_W-1:0]];
  assign st_skip = st_ptr_r != cmp_ptr_r && failed_r[st_slot];
  assign st_go = st_ptr_r != cmp_ptr_r && !failed_r[st_slot] && cmp_done_r[st_slot] &&
      !st_valid_r && !abort_r && read_count_r < 2'(BUFS) &&
      (wait_store_r[st_slot] & ~writes_done_r) == '0;
  assign st_fire = st_valid_r && i_st_ready;
  assign done_slot = i_st_done.slot;

  // failed job status
  always_comb begin
    error_status = status_r[cmp_slot];
    if (bad_root_r[cmp_slot]) begin
      error_status = '0;
      error_status.code = ST_BAD_ROOT;
    end
  end

  // pointwise jobs keep the first read error, or the lower offending index of the two loads
  always_comb begin
    merged_status = status_r[i_ld_done.slot];
    if (i_ld_done.status.code == ST_AXI_ERROR) begin
      if (merged_status.code != ST_AXI_ERROR || i_ld_done.first_error) begin
        merged_status = i_ld_done.status;
      end
    end else if (i_ld_done.status.code == ST_NON_CANONICAL) begin
      if (merged_status.code == ST_DONE ||
          (merged_status.code == ST_NON_CANONICAL &&
           i_ld_done.status.index < merged_status.index)) begin
        merged_status = i_ld_done.status;
      end
    end
  end

  // abort waits for every phase in progress, then ends the remaining jobs
  always_comb begin
    for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
      tw_pending[slot] = active_r[slot] && claimed_r[slot] && !tw_done_r[slot];
      ld_pending[slot] = ld_left_r[slot] != 0;
      st_pending[slot] = active_r[slot] && st_issued_r[slot] && !writes_done_r[slot];
    end
  end

  assign busy = tw_req_valid_r || ld_valid_r || cmp_valid_r || cmp_busy_r || st_valid_r ||
      read_count_r != 0 || tw_pending != '0 || ld_pending != '0 || st_pending != '0;
  assign flush = abort_r && !flushed_r && !busy;

  // results, one a cycle
  always_comb begin
    report = 1'b0;
    report_slot = '0;
    for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
      if (finish_r[slot] && !report) begin
        report = 1'b1;
        report_slot = JOB_ID_W'(slot);
      end
    end
  end

  // per-slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      claimed_r <= '0;
      tw_done_r <= '0;
      bad_root_r <= '0;
      ld_issued_r <= '0;
      cmp_done_r <= '0;
      st_issued_r <= '0;
      failed_r <= '0;
      finish_r <= '0;
      writes_done_r <= '1;
      ld_left_r <= '0;
    end else begin
      if (i_accept) begin
        active_r[i_job.slot] <= 1'b1;
        claimed_r[i_job.slot] <= 1'b0;
        tw_done_r[i_job.slot] <= 1'b0;
        bad_root_r[i_job.slot] <= 1'b0;
        ld_issued_r[i_job.slot] <= 1'b0;
        cmp_done_r[i_job.slot] <= 1'b0;
        st_issued_r[i_job.slot] <= 1'b0;
        failed_r[i_job.slot] <= 1'b0;
        writes_done_r[i_job.slot] <= 1'b0;
      end
      if (claim_go) begin
        claimed_r[claim_slot_r] <= 1'b1;
        if (claim_pointwise) tw_done_r[claim_slot_r] <= 1'b1;
      end
      if (tw_done_valid) begin
        tw_done_r[i_tw_done_slot]  <= 1'b1;
        bad_root_r[i_tw_done_slot] <= i_tw_done_bad_root;
      end
      if (ld_fire && !ld_second_r) ld_issued_r[ld_req_r.slot] <= 1'b1;
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
        ld_left_r[slot] <= ld_left_r[slot] + 2'(ld_fire && ld_req_r.slot == JOB_ID_W'(slot)) -
            2'(ld_done_valid && i_ld_done.slot == JOB_ID_W'(slot));
      end
      if (error_finish) begin
        failed_r[cmp_slot] <= 1'b1;
        finish_r[cmp_slot] <= 1'b1;
        writes_done_r[cmp_slot] <= 1'b1;
      end
      if (cmp_done) cmp_done_r[cmp_slot_r] <= 1'b1;
      if (st_fire) st_issued_r[st_req_r.slot] <= 1'b1;
      if (st_done_valid) begin
        finish_r[done_slot] <= 1'b1;
        writes_done_r[done_slot] <= 1'b1;
      end
      if (flush) begin
        finish_r <= active_r;
        writes_done_r <= '1;
      end
      if (report) begin
        finish_r[report_slot] <= 1'b0;
        active_r[report_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      job_r[i_job.slot].opcode <= i_job.desc.opcode;
      job_r[i_job.slot].coset <= i_job.desc.coset;
      job_r[i_job.slot].layout <= i_job.desc.layout;
      job_r[i_job.slot].log_n <= i_job.desc.log_n;
      job_r[i_job.slot].src <= i_job.desc.src;
      job_r[i_job.slot].dst <= i_job.desc.dst;
      job_r[i_job.slot].src2 <= i_job.desc.src2;
      status_r[i_job.slot] <= '0;
      status_r[i_job.slot].code <= ST_DONE;
    end
    if (ld_done_valid) status_r[i_ld_done.slot] <= merged_status;
    if (error_finish) result_r[cmp_slot] <= error_status;
    if (st_done_valid) result_r[done_slot] <= i_st_done.status;
    if (flush) begin
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
        if (active_r[slot] && !finish_r[slot]) begin
          result_r[slot] <= '0;
          result_r[slot].code <= ST_ABORTED;
        end
      end
    end
  end

  // wait masks: the previous occupant of a slot has completed once a new job takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_load_r  <= '0;
      wait_store_r <= '0;
    end else if (i_accept) begin
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
        wait_load_r[slot][i_job.slot]  <= 1'b0;
        wait_store_r[slot][i_job.slot] <= 1'b0;
      end
      wait_load_r[i_job.slot]  <= i_job.wait_load & ~(slot_mask_t'(1) << i_job.slot);
      wait_store_r[i_job.slot] <= i_job.wait_store & ~(slot_mask_t'(1) << i_job.slot);
    end
  end

  // order and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      ld_ptr_r  <= '0;
      cmp_ptr_r <= '0;
      st_ptr_r  <= '0;
    end else if (abort_r && flushed_r && active_r == '0) begin
      ld_ptr_r  <= wr_ptr_r;
      cmp_ptr_r <= wr_ptr_r;
      st_ptr_r  <= wr_ptr_r;
    end else begin
      if (i_accept) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (ld_fire && !ld_second_r) ld_ptr_r <= ld_ptr_r + 1'b1;
      if (cmp_fire || error_finish) cmp_ptr_r <= cmp_ptr_r + 1'b1;
      if (st_fire || st_skip) st_ptr_r <= st_ptr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) order_r[wr_ptr_r[JOB_ID_W-1:0]] <= i_job.slot;
  end

  // claim stage and table build request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_valid_r <= 1'b0;
      tw_req_valid_r <= 1'b0;
      tw_busy_r <= '0;
      tw_owner_r <= '0;
      stage_buf_r <= '0;
      factor_buf_r <= '0;
    end else begin
      if (i_accept) claim_valid_r <= 1'b1;
      else if (claim_go || flush) claim_valid_r <= 1'b0;

      if (claim_go && !claim_pointwise) tw_req_valid_r <= 1'b1;
      else if (tw_fire) tw_req_valid_r <= 1'b0;

      if (claim_go) begin
        if (claim_coset_job) tw_busy_r <= '1;
        else tw_busy_r[tw_first_free] <= 1'b1;
        if (claim_coset_job) begin
          for (int unsigned buffer = 0; buffer < BUFS; buffer++) tw_owner_r[buffer] <= claim_slot_r;
        end else begin
          tw_owner_r[tw_first_free] <= claim_slot_r;
        end
        stage_buf_r[claim_slot_r]  <= claim_coset_job ? 1'b0 : tw_first_free;
        factor_buf_r[claim_slot_r] <= claim_coset_job ? 1'b1 : tw_first_free;
      end
      for (int unsigned buffer = 0; buffer < BUFS; buffer++) begin
        if (tw_busy_r[buffer] && ((cmp_done && tw_owner_r[buffer] == cmp_slot_r) ||
                                  (error_finish && tw_owner_r[buffer] == cmp_slot))) begin
          tw_busy_r[buffer] <= 1'b0;
        end
      end
      if (flush) tw_busy_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      claim_slot_r <= i_job.slot;
      claim_opcode_r <= i_job.desc.opcode;
      claim_coset_r <= i_job.desc.coset;
      claim_layout_r <= i_job.desc.layout;
      claim_log_n_r <= i_job.desc.log_n;
      claim_root_r <= i_job.desc.root;
      claim_gen_r <= i_job.desc.coset_gen;
    end
    if (claim_go) begin
      tw_req_r.slot <= claim_slot_r;
      tw_req_r.root <= claim_root_r;
      tw_req_r.log_n <= claim_log_n_r;
      tw_req_r.stage_buf <= claim_coset_job ? 1'b0 : tw_first_free;
      tw_req_r.factor_en <= claim_coset_job;
      tw_req_r.factor_buf <= claim_coset_job ? 1'b1 : tw_first_free;
      tw_req_r.factor_start <= claim_opcode_r == OP_FORWARD ? MONT_ONE :
          NINV[claim_log_n_r[SIZE_W-1:0]];
      tw_req_r.factor_step <= claim_gen_r;
      tw_req_r.factor_bitrev <= claim_opcode_r == OP_FORWARD && !claim_layout_r;
      tw_req_r.pre_squares <= '0;
      tw_req_r.stream_en <= 1'b0;
      tw_req_r.stream_squares <= '0;
      tw_req_r.stream_log_wrap <= '0;
      tw_req_r.stream_log_batches <= '0;
      tw_req_r.factor_in_stage <= 1'b0;
      tw_req_r.factor_squares <= '0;
      tw_req_r.stream_coset <= 1'b0;
    end
  end

  // load requests, a pointwise job adds its second source into the factor buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r <= 1'b0;
      ld_second_r <= 1'b0;
      sp_busy_r <= '0;
      next_sp_r <= 1'b0;
      sp_buf_r <= '0;
      read_queue_r <= '0;
      read_head_r <= 1'b0;
      read_count_r <= '0;
    end else begin
      if (ld_go) begin
        ld_valid_r <= 1'b1;
        ld_second_r <= job_r[ld_slot].opcode == OP_POINTWISE;
        sp_busy_r[next_sp_r] <= 1'b1;
        next_sp_r <= !next_sp_r;
      end else if (ld_fire) begin
        ld_valid_r  <= ld_second_r;
        ld_second_r <= 1'b0;
      end
      if (ld_go) sp_buf_r[ld_slot] <= next_sp_r;

      if (st_fire) read_queue_r[read_head_r^read_count_r[0]] <= st_req_r.buf_sel;
      if (st_read_done) begin
        sp_busy_r[read_queue_r[read_head_r]] <= 1'b0;
        read_head_r <= !read_head_r;
      end
      read_count_r <= read_count_r + 2'(st_fire) - 2'(st_read_done);
      if (error_finish) sp_busy_r[sp_buf_r[cmp_slot]] <= 1'b0;
      if (flush) sp_busy_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ld_go) begin
      ld_req_r.slot <= ld_slot;
      ld_req_r.addr <= job_r[ld_slot].src;
      ld_req_r.log_n <= job_r[ld_slot].log_n;
      ld_req_r.buf_sel <= next_sp_r;
      ld_req_r.to_twiddle <= 1'b0;
      ld_req_r.bitrev <= job_r[ld_slot].opcode != OP_POINTWISE && !job_r[ld_slot].layout;
      ld_req_r.tile <= 1'b0;
      ld_req_r.log_rows <= '0;
      ld_req_r.log_pitch <= '0;
      ld_req_r.tile_shrink <= '0;
      ld_req_r.spad_base <= '0;
      ld_req_r.index_base <= '0;
    end else if (ld_fire && ld_second_r) begin
      ld_req_r.addr <= job_r[ld_req_r.slot].src2;
      ld_req_r.buf_sel <= factor_buf_r[ld_req_r.slot];
      ld_req_r.to_twiddle <= 1'b1;
      ld_req_r.bitrev <= 1'b0;
    end
  end

  // compute requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      cmp_busy_r  <= 1'b0;
    end else begin
      if (cmp_go) cmp_valid_r <= 1'b1;
      else if (cmp_fire) cmp_valid_r <= 1'b0;
      if (cmp_go) cmp_busy_r <= 1'b1;
      else if (cmp_done) cmp_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_go) begin
      cmp_slot_r <= cmp_slot;
      cmp_req_r.slot <= cmp_slot;
      cmp_req_r.buf_sel <= sp_buf_r[cmp_slot];
      cmp_req_r.log_n <= job_r[cmp_slot].log_n;
      cmp_req_r.log_m <= job_r[cmp_slot].log_n;
      cmp_req_r.dif <= job_r[cmp_slot].opcode == OP_FORWARD && job_r[cmp_slot].layout;
      cmp_req_r.pre_scale <= job_r[cmp_slot].opcode == OP_POINTWISE ||
          (job_r[cmp_slot].opcode == OP_FORWARD && job_r[cmp_slot].coset);
      cmp_req_r.post_scale <= job_r[cmp_slot].opcode == OP_INVERSE;
      cmp_req_r.skip_stages <= job_r[cmp_slot].opcode == OP_POINTWISE;
      cmp_req_r.scale_table <= job_r[cmp_slot].opcode == OP_POINTWISE || job_r[cmp_slot].coset;
      cmp_req_r.scale_const <= NINV[job_r[cmp_slot].log_n[SIZE_W-1:0]];
      cmp_req_r.stage_buf <= stage_buf_r[cmp_slot];
      cmp_req_r.factor_buf <= factor_buf_r[cmp_slot];
      cmp_req_r.factor_wait <= 1'b0;
      cmp_req_r.coset_pre <= 1'b0;
      cmp_req_r.coset_post <= 1'b0;
    end
  end

  // store requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_valid_r <= 1'b0;
    end else begin
      if (st_go) st_valid_r <= 1'b1;
      else if (st_fire) st_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_go) begin
      st_req_r.slot <= st_slot;
      st_req_r.addr <= job_r[st_slot].dst;
      st_req_r.log_n <= job_r[st_slot].log_n;
      st_req_r.buf_sel <= sp_buf_r[st_slot];
      st_req_r.to_twiddle <= 1'b0;
      st_req_r.bitrev <= 1'b0;
      st_req_r.tile <= 1'b0;
      st_req_r.log_rows <= '0;
      st_req_r.log_pitch <= '0;
      st_req_r.tile_shrink <= '0;
      st_req_r.spad_base <= '0;
      st_req_r.index_base <= '0;
    end
  end

  // abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r   <= 1'b0;
      flushed_r <= 1'b0;
    end else begin
      if (i_abort) abort_r <= 1'b1;
      else if (flushed_r && active_r == '0) abort_r <= 1'b0;
      if (flush) flushed_r <= 1'b1;
      else if (flushed_r && active_r == '0 && !i_abort) flushed_r <= 1'b0;
    end
  end

  // A failed job is reported and frees its slot before the store pointer has skipped it, so a
  // slot still in the store window is not handed out again.
  function automatic logic slot_queued(input logic [JOB_ID_W-1:0] slot);
    logic [ORDER_W-1:0] count;
    logic queued;
    count  = wr_ptr_r - st_ptr_r;
    queued = count >= ORDER_W'(JOB_SLOTS);
    for (int unsigned entry = 0; entry < JOB_SLOTS; entry++) begin
      if (ORDER_W'(entry) < count && order_r[st_ptr_r[JOB_ID_W-1:0]+JOB_ID_W'(entry)] == slot) begin
        queued = 1'b1;
      end
    end
    return queued;
  endfunction


  assign o_report_valid = report;
  assign o_report_slot = report_slot;
  assign o_report = result_r[report_slot];
  assign o_tw_req_valid = tw_req_valid_r;
  assign o_tw_req = tw_req_r;
  assign o_ld_valid = ld_valid_r;
  assign o_ld = ld_req_r;
  assign o_cmp_valid = cmp_valid_r;
  assign o_cmp = cmp_req_r;
  assign o_st_valid = st_valid_r;
  assign o_st = st_req_r;

  // assertions
  a_fourstep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fs_active |-> active_r == '0 && !claim_valid_r && !tw_req_valid_r && !ld_valid_r &&
      !cmp_valid_r && !cmp_busy_r && !st_valid_r && read_count_r == '0);

  a_slot_free_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> !active_r[i_job.slot]);

  a_tw_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claim_go |-> (claim_coset_job ? tw_busy_r == '0 : !tw_busy_r[tw_first_free]));

  for (genvar buffer = 0; buffer < BUFS; buffer++) begin : g_tw_owner
    a_tw_owner_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tw_busy_r[buffer] |-> active_r[tw_owner_r[buffer]] && !failed_r[tw_owner_r[buffer]]);
  end

  a_sp_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_go |-> !sp_busy_r[next_sp_r]);

  a_sp_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_go |-> sp_busy_r[sp_buf_r[cmp_slot]] && read_count_r < 2'(BUFS) &&
      !(read_count_r != 0 && read_queue_r[read_head_r] == sp_buf_r[cmp_slot]) &&
      !(st_valid_r && st_req_r.buf_sel == sp_buf_r[cmp_slot]));

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_ptr_r - ld_ptr_r <= wr_ptr_r - st_ptr_r &&
      ld_ptr_r - cmp_ptr_r <= ld_ptr_r - st_ptr_r);

  a_tw_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tw_done_valid |-> active_r[i_tw_done_slot] && claimed_r[i_tw_done_slot] &&
      !tw_done_r[i_tw_done_slot]);

  a_ld_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_done_valid |-> ld_left_r[i_ld_done.slot] != 0 ||
      (ld_fire && ld_req_r.slot == i_ld_done.slot));

  a_cmp_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmp_done |-> cmp_busy_r);

  a_read_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st_read_done |-> read_count_r != 0);

  a_st_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_done_valid |-> st_issued_r[i_st_done.slot] && !writes_done_r[i_st_done.slot]);

  a_report_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) report |-> active_r[report_slot]);

endmodule
