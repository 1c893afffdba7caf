module bnt_seq_formal
  import bnt_pkg::*;
#(
    parameter int unsigned         LOG_ONCHIP   = 4,
    parameter int unsigned         FIELD_W      = 16,
    parameter logic        [255:0] MODULUS      = 256'h3001,
    parameter int unsigned         RESET_CYCLES = 1,
    parameter bit                  ANY_SLOT     = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_job_req,
    input  logic [ JOB_ID_W-1:0] i_job_slot,
    input  logic [          1:0] i_job_op,
    input  logic                 i_job_coset,
    input  logic [  LOG_N_W-1:0] i_job_log_n,
    input  logic [JOB_SLOTS-1:0] i_job_wait_load,
    input  logic [JOB_SLOTS-1:0] i_job_wait_store,
    input  logic                 i_abort,
    input  logic                 i_tw_ready,
    input  logic                 i_tw_go,
    input  logic [ JOB_ID_W-1:0] i_tw_slot,
    input  logic                 i_tw_bad_root,
    input  logic                 i_ld_ready,
    input  logic                 i_ld_go,
    input  logic [ JOB_ID_W-1:0] i_ld_slot,
    input  logic                 i_ld_err,
    input  logic                 i_cmp_ready,
    input  logic                 i_cmp_go,
    input  logic                 i_st_ready,
    input  logic                 i_read_go,
    input  logic                 i_st_go,
    input  logic [ JOB_ID_W-1:0] i_st_slot,
    output logic                 o_rst_n,
    output logic                 o_ok_sp,
    output logic                 o_ok_tw
);

  localparam int unsigned BUFFERS = 2;

  logic [1:0] reset_count_r = '0;
  logic rst_n;

  logic job_valid;
  logic [JOB_ID_W-1:0] next_slot_r;
  job_t job;
  logic job_ready;
  logic result_valid;
  logic [JOB_ID_W-1:0] result_slot;
  job_status_t result;
  logic tw_req_valid;
  tw_req_t tw_req;
  logic tw_done_valid;
  logic tw_cancel;
  logic ld_valid;
  dma_req_t ld;
  logic ld_done_valid;
  dma_done_t ld_done;
  logic cmp_valid;
  cmp_req_t cmp;
  logic cmp_done;
  logic st_valid;
  dma_req_t st;
  logic st_read_done;
  logic st_done_valid;
  dma_done_t st_done;

  // units around the sequencer
  logic tw_fire;
  logic ld_fire;
  logic cmp_fire;
  logic st_fire;
  logic [JOB_SLOTS-1:0] tw_owed_r;
  logic [JOB_SLOTS-1:0][1:0] ld_owed_r;
  logic cmp_owed_r;
  logic [JOB_ID_W-1:0] cmp_slot_r;
  logic [1:0] read_count_r;
  logic read_head_r;
  logic [BUFFERS-1:0][JOB_ID_W-1:0] read_slot_r;
  logic [BUFFERS-1:0] read_buf_r;
  logic [JOB_SLOTS-1:0] st_owed_r;
  logic [JOB_SLOTS-1:0] st_read_r;
  logic [JOB_ID_W-1:0] read_slot;
  logic read_buf;

  // buffer owners
  logic [BUFFERS-1:0] sp_held_r;
  logic [BUFFERS-1:0][JOB_ID_W-1:0] sp_owner_r;
  logic [BUFFERS-1:0] tw_held_r;
  logic [BUFFERS-1:0][JOB_ID_W-1:0] tw_owner_r;
  logic sp_take;
  logic [JOB_ID_W-1:0] fail_slot;
  logic fail;
  logic flush;
  logic ok_sp_take;
  logic ok_sp_use;
  logic ok_tw_take;
  logic ok_tw_use;

  // a reset of RESET_CYCLES at the start
  // simulation needs more than one cycle because the unit's own assertions take a reset that
  // ends on the first edge as already over
  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n = (reset_count_r == 2'(RESET_CYCLES));

  // resident jobs of any kind with free wait masks
  // slots follow job order as the command queue hands them out, unless ANY_SLOT lets a job
  // take any free slot
  always_ff @(posedge i_clk) begin
    if (!rst_n) next_slot_r <= '0;
    else if (job_valid && job_ready) next_slot_r <= next_slot_r + 1'b1;
  end

  always_comb begin
    job = '0;
    job.slot = ANY_SLOT ? i_job_slot : next_slot_r;
    job.desc.opcode = (i_job_op == 2'd3) ? OP_FORWARD : opcode_e'(i_job_op);
    job.desc.coset = i_job_coset;
    job.desc.log_n = (i_job_log_n == '0 || i_job_log_n > LOG_N_W'(LOG_ONCHIP)) ?
        LOG_N_W'(1) : i_job_log_n;
    job.wait_load = i_job_wait_load;
    job.wait_store = i_job_wait_store;
  end
  assign job_valid = i_job_req;

  // table builds, loads and stores finish in any order, each exactly once
  assign tw_fire = tw_req_valid && i_tw_ready;
  assign ld_fire = ld_valid && i_ld_ready;
  assign cmp_fire = cmp_valid && i_cmp_ready;
  assign st_fire = st_valid && i_st_ready;

  assign tw_done_valid = i_tw_go && tw_owed_r[i_tw_slot];
  assign ld_done_valid = i_ld_go && (ld_owed_r[i_ld_slot] != '0);
  assign cmp_done = i_cmp_go && cmp_owed_r;
  assign st_read_done = i_read_go && (read_count_r != '0);
  assign st_done_valid = i_st_go && st_owed_r[i_st_slot] && st_read_r[i_st_slot];
  assign read_slot = read_slot_r[read_head_r];
  assign read_buf = read_buf_r[read_head_r];

  always_comb begin
    ld_done = '0;
    ld_done.slot = i_ld_slot;
    ld_done.status.code = i_ld_err ? ST_AXI_ERROR : ST_DONE;
    st_done = '0;
    st_done.slot = i_st_slot;
    st_done.status.code = ST_DONE;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tw_owed_r    <= '0;
      ld_owed_r    <= '0;
      cmp_owed_r   <= 1'b0;
      read_count_r <= '0;
      read_head_r  <= 1'b0;
      st_owed_r    <= '0;
      st_read_r    <= '0;
    end else begin
      if (tw_done_valid) tw_owed_r[i_tw_slot] <= 1'b0;
      if (tw_fire) tw_owed_r[tw_req.slot] <= 1'b1;
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
        ld_owed_r[slot] <= ld_owed_r[slot] + 2'(ld_fire && ld.slot == JOB_ID_W'(slot)) -
            2'(ld_done_valid && i_ld_slot == JOB_ID_W'(slot));
      end
      if (cmp_fire) begin
        cmp_owed_r <= 1'b1;
        cmp_slot_r <= cmp.slot;
      end else if (cmp_done) begin
        cmp_owed_r <= 1'b0;
      end
      if (st_fire) begin
        read_slot_r[read_head_r^read_count_r[0]] <= st.slot;
        read_buf_r[read_head_r^read_count_r[0]] <= st.buf_sel;
        st_owed_r[st.slot] <= 1'b1;
        st_read_r[st.slot] <= 1'b0;
      end
      if (st_read_done) begin
        read_head_r <= !read_head_r;
        st_read_r[read_slot] <= 1'b1;
      end
      read_count_r <= read_count_r + 2'(st_fire) - 2'(st_read_done);
      if (st_done_valid) st_owed_r[i_st_slot] <= 1'b0;
    end
  end

  bnt_seq #(
      .LANES     (1),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_job_valid       (job_valid),
      .i_job             (job),
      .o_job_ready       (job_ready),
      .i_abort           (i_abort),
      .o_result_valid    (result_valid),
      .o_result_slot     (result_slot),
      .o_result          (result),
      .o_tw_req_valid    (tw_req_valid),
      .o_tw_req          (tw_req),
      .i_tw_req_ready    (i_tw_ready),
      .i_tw_done_valid   (tw_done_valid),
      .i_tw_done_slot    (i_tw_slot),
      .i_tw_done_bad_root(i_tw_bad_root),
      .o_tw_cancel       (tw_cancel),
      .o_ld_valid        (ld_valid),
      .o_ld              (ld),
      .i_ld_ready        (i_ld_ready),
      .i_ld_done_valid   (ld_done_valid),
      .i_ld_done         (ld_done),
      .o_cmp_valid       (cmp_valid),
      .o_cmp             (cmp),
      .i_cmp_ready       (i_cmp_ready),
      .i_cmp_done        (cmp_done),
      .o_st_valid        (st_valid),
      .o_st              (st),
      .i_st_ready        (i_st_ready),
      .i_st_read_done    (st_read_done),
      .i_st_done_valid   (st_done_valid),
      .i_st_done         (st_done),
      .i_rd_err_valid    (1'b0),
      .i_rd_err_slot     ('0),
      .o_rd_err_first    (),
      .i_wr_err_valid    (1'b0),
      .i_wr_err_slot     ('0),
      .o_wr_err_first    ()
  );

  // a buffer is taken by the request that first writes it and given back when the store has
  // read it, when the job's compute is done, or when the job fails or is flushed
  // failure and flush are not visible at the ports, so they are read from the sequencer
  assign fail = u_dut.u_resident.error_finish;
  assign fail_slot = u_dut.u_resident.cmp_slot;
  assign flush = u_dut.u_resident.flush;
  assign sp_take = ld_fire && !ld.to_twiddle;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sp_held_r <= '0;
      tw_held_r <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
        if (st_read_done && read_buf == 1'(buffer)) sp_held_r[buffer] <= 1'b0;
        if (fail && sp_owner_r[buffer] == fail_slot) sp_held_r[buffer] <= 1'b0;
        if (cmp_done && tw_owner_r[buffer] == cmp_slot_r) tw_held_r[buffer] <= 1'b0;
        if (fail && tw_owner_r[buffer] == fail_slot) tw_held_r[buffer] <= 1'b0;
      end
      if (sp_take) begin
        sp_held_r[ld.buf_sel]  <= 1'b1;
        sp_owner_r[ld.buf_sel] <= ld.slot;
      end
      if (ld_fire && ld.to_twiddle) begin
        tw_held_r[ld.buf_sel]  <= 1'b1;
        tw_owner_r[ld.buf_sel] <= ld.slot;
      end
      if (tw_fire) begin
        tw_held_r[tw_req.stage_buf]  <= 1'b1;
        tw_owner_r[tw_req.stage_buf] <= tw_req.slot;
        if (tw_req.factor_en) begin
          tw_held_r[tw_req.factor_buf]  <= 1'b1;
          tw_owner_r[tw_req.factor_buf] <= tw_req.slot;
        end
      end
      if (flush) begin
        sp_held_r <= '0;
        tw_held_r <= '0;
      end
    end
  end

  // no buffer is taken while another job holds it, and every request uses buffers its job holds
  assign ok_sp_take = !sp_take || !sp_held_r[ld.buf_sel];
  assign ok_sp_use = (!cmp_fire || (sp_held_r[cmp.buf_sel] && sp_owner_r[cmp.buf_sel] == cmp.slot))
      && (!st_fire || (sp_held_r[st.buf_sel] && sp_owner_r[st.buf_sel] == st.slot));
  assign ok_tw_take = (!tw_fire || (!tw_held_r[tw_req.stage_buf] &&
      (!tw_req.factor_en || !tw_held_r[tw_req.factor_buf]))) &&
      (!(ld_fire && ld.to_twiddle) || !tw_held_r[ld.buf_sel]);
  assign ok_tw_use = !cmp_fire || ((cmp.skip_stages ||
      (tw_held_r[cmp.stage_buf] && tw_owner_r[cmp.stage_buf] == cmp.slot)) &&
      (!cmp.scale_table || (tw_held_r[cmp.factor_buf] && tw_owner_r[cmp.factor_buf] == cmp.slot)));

  assign o_rst_n = rst_n;
  assign o_ok_sp = !rst_n || (ok_sp_take && ok_sp_use);
  assign o_ok_tw = !rst_n || (ok_tw_take && ok_tw_use);

endmodule
