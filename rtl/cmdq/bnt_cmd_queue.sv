module bnt_cmd_queue
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P,
    parameter int unsigned MAX_LOG_N = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_enable,
    input  logic                  i_abort,
    input  logic                  i_ring_reset,
    input  logic [AXI_ADDR_W-1:0] i_ring_base,
    input  logic [RING_IDX_W-1:0] i_ring_size,
    input  logic [RING_IDX_W-1:0] i_ring_head,
    output logic [RING_IDX_W-1:0] o_ring_tail,
    output logic                  o_busy,
    output logic [           2:0] o_jobs,

    output logic                  o_complete_valid,
    output logic [          31:0] o_complete_status,
    output logic [RING_IDX_W-1:0] o_complete_index,
    output logic                  o_complete_irq,

    output logic                  o_qerr_valid,
    output logic                  o_qerr_channel,
    output logic [           1:0] o_qerr_resp,
    output logic [RING_IDX_W-1:0] o_qerr_index,
    output logic [AXI_ADDR_W-1:0] o_qerr_addr,

    output logic                  o_dfetch_valid,
    output logic [AXI_ADDR_W-1:0] o_dfetch_addr,
    input  logic                  i_dfetch_ready,
    input  logic                  i_desc_valid,
    input  logic [AXI_DATA_W-1:0] i_desc_data,
    input  logic                  i_desc_last,
    input  logic [           1:0] i_desc_resp,

    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_ready,
    output logic o_abort,

    input logic                       i_result_valid,
    input logic        [JOB_ID_W-1:0] i_result_slot,
    input job_status_t                i_result,

    output logic                  o_swr_valid,
    output logic [AXI_ADDR_W-1:0] o_swr_addr,
    output logic [          95:0] o_swr_data,
    input  logic                  i_swr_ready,
    input  logic                  i_swr_done_valid,
    input  logic [           1:0] i_swr_done_resp
);

  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned SLOT_SHIFT = $clog2(SLOT_BYTES);
  localparam int unsigned BEAT_ALIGN_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned TILE_ALIGN_W = 8;
  localparam int unsigned END_W = AXI_ADDR_W + 1;
  localparam int unsigned HALF_W = SLOT_W / 2;
  localparam int unsigned SEQ_W = JOB_ID_W;
  localparam logic [255:0] FIELD_MODULUS = MODULUS & field_mask(FIELD_W);

  // descriptor holding register
  typedef enum logic [2:0] {
    HOLD_EMPTY,
    HOLD_FETCH,
    HOLD_BEATS,
    HOLD_CHECK,
    HOLD_READY
  } hold_e;

  // in-flight job entries
  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_QUEUED,
    ENTRY_RUN,
    ENTRY_DONE
  } entry_e;

  typedef struct packed {
    logic [RING_IDX_W-1:0] index;
    logic                  irq;
    logic                  has_writes;
    logic [AXI_ADDR_W-1:0] dst;
    logic [END_W-1:0]      dst_end;
    job_status_t           result;
  } entry_t;

  hold_e                        hold_r;
  hold_e                        hold_nxt;
  logic        [AXI_DATA_W-1:0] beat0_r;
  logic        [    DESC_W-1:0] raw_desc;
  desc_t                        desc_r;
  logic                         hold_abort_r;
  logic        [     SEQ_W-1:0] hold_seq_r;
  logic        [RING_IDX_W-1:0] hold_index_r;
  logic        [AXI_ADDR_W-1:0] hold_addr_r;
  logic        [           1:0] hold_resp_r;

  // first check stage
  logic                         bad_op_r;
  logic                         bad_log_n_r;
  logic                         bad_align_r;
  logic                         gen_hi_lt_r;
  logic                         gen_hi_eq_r;
  logic                         gen_lo_lt_r;
  logic                         resident_r;
  logic        [     END_W-1:0] src_end_r;
  logic        [     END_W-1:0] dst_end_r;
  logic        [     END_W-1:0] src2_end_r;

  // second check stage
  logic                         bad_desc_r;
  logic        [ JOB_SLOTS-1:0] wait_load_r;
  logic        [ JOB_SLOTS-1:0] wait_store_r;

  entry_e      [ JOB_SLOTS-1:0] entry_state_r;
  entry_t      [ JOB_SLOTS-1:0] entry_r;
  logic        [     SEQ_W-1:0] fetch_seq_r;
  logic        [     SEQ_W-1:0] tail_seq_r;
  logic        [           2:0] in_flight_r;
  logic        [RING_IDX_W-1:0] fetch_index_r;
  logic        [RING_IDX_W-1:0] tail_r;
  logic                         fetch_sent_r;
  logic                         fetch_stop_r;
  logic                         report_stop_r;
  logic                         report_armed_r;
  logic                         swr_pending_r;
  logic                         swr_wait_r;
  logic        [AXI_ADDR_W-1:0] swr_addr_r;
  logic        [          95:0] swr_data_r;

  logic                         fetch_go;
  logic                         fetch_fire;
  logic                         fetch_withdraw;
  logic                         fetch_pending;
  logic                         job_fire;
  logic                         hold_finish;
  logic                         swr_start;
  logic                         swr_resume;
  logic                         swr_ok;
  logic                         swr_fail;
  logic                         retire;
  logic                         desc_fail;
  logic        [     END_W-1:0] vec_len_r;
  logic        [RING_IDX_W-1:0] fetch_index_next;
  logic        [RING_IDX_W-1:0] tail_next;
  logic                         source_overlap;
  logic        [ JOB_SLOTS-1:0] wait_load;
  logic        [ JOB_SLOTS-1:0] wait_store;
  job_status_t                  hold_status;
  job_status_t                  tail_result;

  function automatic logic overlaps(input logic [END_W-1:0] a_start, a_end, b_start, b_end);
    return a_start < b_end && b_start < a_end;
  endfunction

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_IDX_W-1:0] size);
    return (index + 1'b1 == size) ? '0 : index + 1'b1;
  endfunction

  // keep the upper ring base plus one in a register, leaving a short add and a select for a
  // descriptor address. the ring base changes only while the queue is disabled.
  localparam int unsigned RING_LOW_W = RING_IDX_W + DESC_SHIFT;

  logic [AXI_ADDR_W-1:RING_LOW_W] ring_base_inc_r;

  always_ff @(posedge i_clk) ring_base_inc_r <= i_ring_base[AXI_ADDR_W-1:RING_LOW_W] + 1'b1;

  function automatic logic [AXI_ADDR_W-1:0] ring_addr(input logic [RING_IDX_W-1:0] index);
    logic [RING_LOW_W:0] low;
    low = {1'b0, i_ring_base[RING_LOW_W-1:0]} + ((RING_LOW_W + 1)'(index) << DESC_SHIFT);
    return {
      low[RING_LOW_W] ? ring_base_inc_r : i_ring_base[AXI_ADDR_W-1:RING_LOW_W], low[RING_LOW_W-1:0]
    };
  endfunction

  assign raw_desc = {i_desc_data, beat0_r};
  assign fetch_index_next = ring_next(fetch_index_r, i_ring_size);
  assign tail_next = ring_next(tail_r, i_ring_size);
  assign tail_result = entry_r[tail_seq_r].result;

  // fetch one descriptor at a time into the holding register
  assign fetch_go = i_enable && !fetch_stop_r && hold_r == HOLD_EMPTY && in_flight_r < 3'(JOBS_IN_FLIGHT)
      && i_ring_size != 0 && fetch_index_r != i_ring_head;
  assign fetch_fire = o_dfetch_valid && i_dfetch_ready;
  assign fetch_pending = hold_r == HOLD_FETCH && !fetch_sent_r;

  // A fetch that the read DMA has not taken yet is withdrawn once the queue is disabled, because
  // the read address channel can stay busy for any number of cycles after the decision.
  assign fetch_withdraw = fetch_pending && !i_enable;
  assign desc_fail = i_desc_valid && i_desc_last && (i_desc_resp != AXI_RESP_OKAY || hold_resp_r != AXI_RESP_OKAY);

  always_comb begin
    hold_nxt = hold_r;
    case (hold_r)
      HOLD_EMPTY: if (fetch_go) hold_nxt = HOLD_FETCH;
      HOLD_FETCH: begin
        if (fetch_withdraw) hold_nxt = HOLD_EMPTY;
        else if (i_desc_valid && i_desc_last) hold_nxt = desc_fail ? HOLD_EMPTY : HOLD_BEATS;
      end
      HOLD_BEATS: hold_nxt = HOLD_CHECK;
      HOLD_CHECK: hold_nxt = HOLD_READY;
      HOLD_READY: if (hold_finish || job_fire) hold_nxt = HOLD_EMPTY;
      default: hold_nxt = HOLD_EMPTY;
    endcase
  end

  assign o_dfetch_valid = fetch_pending && i_enable;
  assign o_dfetch_addr  = hold_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= HOLD_EMPTY;
      hold_abort_r <= 1'b0;
      hold_resp_r <= AXI_RESP_OKAY;
      fetch_sent_r <= 1'b0;
    end else begin
      hold_r <= hold_nxt;
      if (hold_r == HOLD_EMPTY) begin
        hold_abort_r <= 1'b0;
        hold_resp_r  <= AXI_RESP_OKAY;
        fetch_sent_r <= 1'b0;
      end else if (i_abort) begin
        hold_abort_r <= 1'b1;
      end
      if (fetch_fire) fetch_sent_r <= 1'b1;
      if (i_desc_valid && !i_desc_last && i_desc_resp != AXI_RESP_OKAY) hold_resp_r <= i_desc_resp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_r == HOLD_EMPTY && fetch_go) begin
      hold_index_r <= fetch_index_r;
      hold_addr_r  <= ring_addr(fetch_index_r);
    end
    if (i_desc_valid && !i_desc_last) beat0_r <= i_desc_data;
    if (i_desc_valid && i_desc_last) begin
      desc_r <= desc_decode(raw_desc);
      vec_len_r <= END_W'(1'b1) << (beat0_r[DESC_CTRL_LSB+4+:LOG_N_W] + LOG_N_W'(SLOT_SHIFT));
    end
  end

  // descriptor checks, two stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_op_r <= 1'b0;
      bad_log_n_r <= 1'b0;
      resident_r <= 1'b0;
      bad_align_r <= 1'b0;
      gen_hi_lt_r <= 1'b0;
      gen_hi_eq_r <= 1'b0;
      gen_lo_lt_r <= 1'b0;
    end else if (hold_r == HOLD_BEATS) begin
      bad_op_r <= desc_r.opcode == OP_RESERVED;
      bad_log_n_r <= desc_r.log_n == 0 || desc_r.log_n > LOG_N_W'(MAX_LOG_N);
      resident_r <= desc_r.log_n <= LOG_N_W'(LOG_ONCHIP);
      // pointwise chunks are plain bursts, so only four-step transforms need whole tiles
      bad_align_r <= desc_r.src[BEAT_ALIGN_W-1:0] != 0 || desc_r.dst[BEAT_ALIGN_W-1:0] != 0 ||
          (desc_r.opcode == OP_POINTWISE && desc_r.src2[BEAT_ALIGN_W-1:0] != 0) ||
          (desc_r.log_n > LOG_N_W'(LOG_ONCHIP) && desc_r.opcode != OP_POINTWISE &&
           (desc_r.src[TILE_ALIGN_W-1:0] != 0 || desc_r.dst[TILE_ALIGN_W-1:0] != 0));
      // the upper half of a narrow modulus is zero, which makes this compare constant
      /* verilator lint_off UNSIGNED */
      gen_hi_lt_r <= desc_r.coset_gen[SLOT_W-1:HALF_W] < FIELD_MODULUS[SLOT_W-1:HALF_W];
      /* verilator lint_on UNSIGNED */
      gen_hi_eq_r <= desc_r.coset_gen[SLOT_W-1:HALF_W] == FIELD_MODULUS[SLOT_W-1:HALF_W];
      gen_lo_lt_r <= desc_r.coset_gen[HALF_W-1:0] < FIELD_MODULUS[HALF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_r == HOLD_BEATS) begin
      src_end_r  <= range_end(desc_r.src, vec_len_r);
      dst_end_r  <= range_end(desc_r.dst, vec_len_r);
      src2_end_r <= range_end(desc_r.src2, vec_len_r);
    end
  end

  // a job waits on every earlier job in flight whose destination its sources or destination touch
  always_comb begin
    for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
      wait_load[slot]  = 1'b0;
      wait_store[slot] = 1'b0;
      if (entry_state_r[slot] != ENTRY_FREE && entry_r[slot].has_writes &&
          SEQ_W'(slot) != hold_seq_r) begin
        wait_load[slot] = overlaps(END_W'(desc_r.src), src_end_r, END_W'(entry_r[slot].dst),
                                   entry_r[slot].dst_end) ||
            (desc_r.opcode == OP_POINTWISE && overlaps(
             END_W'(desc_r.src2), src2_end_r, END_W'(entry_r[slot].dst), entry_r[slot].dst_end));
        wait_store[slot] = overlaps(END_W'(desc_r.dst), dst_end_r, END_W'(entry_r[slot].dst),
                                    entry_r[slot].dst_end);
      end
    end
    source_overlap = (overlaps(END_W'(desc_r.src), src_end_r, END_W'(desc_r.dst), dst_end_r) &&
                      desc_r.src != desc_r.dst) ||
        (desc_r.opcode == OP_POINTWISE &&
         overlaps(END_W'(desc_r.src2), src2_end_r, END_W'(desc_r.dst), dst_end_r) &&
         desc_r.src2 != desc_r.dst);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_desc_r   <= 1'b0;
      wait_load_r  <= '0;
      wait_store_r <= '0;
    end else begin
      if (hold_r == HOLD_CHECK) begin
        bad_desc_r <= bad_op_r || bad_log_n_r || bad_align_r ||
            (desc_r.opcode != OP_POINTWISE && desc_r.coset &&
             !(gen_hi_lt_r || (gen_hi_eq_r && gen_lo_lt_r))) ||
            (!resident_r && source_overlap);
        wait_load_r <= wait_load;
        wait_store_r <= wait_store;
      end
    end
  end

  // hand-off, or completion here for bad and aborted descriptors
  assign hold_finish = hold_r == HOLD_READY && (bad_desc_r || hold_abort_r || i_abort);
  assign o_job_valid = hold_r == HOLD_READY && !bad_desc_r && !hold_abort_r && !i_abort;
  assign job_fire = o_job_valid && i_job_ready;
  assign o_abort = i_abort;

  always_comb begin
    o_job = '0;
    o_job.slot = hold_seq_r;
    o_job.desc = desc_r;
    o_job.wait_load = wait_load_r;
    o_job.wait_store = wait_store_r;
  end

  always_comb begin
    hold_status = '0;
    hold_status.code = bad_desc_r ? ST_BAD_DESC : ST_ABORTED;
  end

  // status write in ring order, one at a time
  assign swr_start = !swr_pending_r && !swr_wait_r && !report_stop_r && in_flight_r != 0 &&
      entry_state_r[tail_seq_r] == ENTRY_DONE;
  assign swr_ok = i_swr_done_valid && i_swr_done_resp == AXI_RESP_OKAY;
  assign swr_fail = i_swr_done_valid && i_swr_done_resp != AXI_RESP_OKAY;
  assign retire = swr_ok;

  // After a failed status write every job keeps its outcome until the queue has been disabled
  // and enabled again, and the failed status word is then written first. A job is never run twice.
  assign swr_resume = report_armed_r && i_enable;
  assign o_swr_valid = swr_pending_r;
  assign o_swr_addr = swr_addr_r;
  assign o_swr_data = swr_data_r;

  always_ff @(posedge i_clk) begin
    if (swr_start) begin
      swr_addr_r <= ring_addr(tail_r);
      swr_data_r <= {tail_result.err_addr, status_word(tail_result)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swr_pending_r <= 1'b0;
      swr_wait_r <= 1'b0;
    end else begin
      if (swr_start) swr_pending_r <= 1'b1;
      else if (o_swr_valid && i_swr_ready) swr_pending_r <= 1'b0;
      if (swr_start) swr_wait_r <= 1'b1;
      else if (i_swr_done_valid) swr_wait_r <= 1'b0;
    end
  end

  // entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) entry_state_r[slot] <= ENTRY_FREE;
      fetch_seq_r <= '0;
      tail_seq_r  <= '0;
      in_flight_r <= '0;
      hold_seq_r  <= '0;
    end else begin
      if (hold_r == HOLD_EMPTY && fetch_go) begin
        hold_seq_r <= fetch_seq_r;
        entry_state_r[fetch_seq_r] <= ENTRY_QUEUED;
        fetch_seq_r <= fetch_seq_r + 1'b1;
      end
      if ((hold_r == HOLD_FETCH && desc_fail) || fetch_withdraw) begin
        entry_state_r[hold_seq_r] <= ENTRY_FREE;
        fetch_seq_r <= hold_seq_r;
      end
      if (job_fire) entry_state_r[hold_seq_r] <= ENTRY_RUN;
      if (hold_finish) entry_state_r[hold_seq_r] <= ENTRY_DONE;
      if (i_result_valid) entry_state_r[i_result_slot] <= ENTRY_DONE;
      if (retire) begin
        entry_state_r[tail_seq_r] <= ENTRY_FREE;
        tail_seq_r <= tail_seq_r + 1'b1;
      end
      // a job counts from the cycle after the read DMA takes its fetch
      in_flight_r <= in_flight_r + 3'(fetch_fire) - 3'(hold_r == HOLD_FETCH && desc_fail) -
          3'(retire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) entry_r[slot].has_writes <= 1'b0;
    end else begin
      if (hold_r == HOLD_CHECK) begin
        entry_r[hold_seq_r].index <= hold_index_r;
        entry_r[hold_seq_r].irq <= desc_r.irq;
        entry_r[hold_seq_r].has_writes <= 1'b0;
        entry_r[hold_seq_r].dst <= desc_r.dst;
        entry_r[hold_seq_r].dst_end <= dst_end_r;
      end
      if (job_fire) entry_r[hold_seq_r].has_writes <= 1'b1;
      if (hold_finish) entry_r[hold_seq_r].result <= hold_status;
      if (i_result_valid) entry_r[i_result_slot].result <= i_result;
    end
  end

  // ring pointers and queue errors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_index_r <= '0;
      tail_r <= '0;
      fetch_stop_r <= 1'b0;
      report_stop_r <= 1'b0;
      report_armed_r <= 1'b0;
    end else if (i_ring_reset) begin
      fetch_index_r <= '0;
      tail_r <= '0;
      fetch_stop_r <= 1'b0;
      report_stop_r <= 1'b0;
      report_armed_r <= 1'b0;
    end else begin
      if (hold_r == HOLD_EMPTY && fetch_go) fetch_index_r <= fetch_index_next;
      if (fetch_withdraw) fetch_index_r <= hold_index_r;
      if (swr_ok) tail_r <= tail_next;
      if (hold_r == HOLD_FETCH && desc_fail) fetch_stop_r <= 1'b1;

      // held status words wait for the enable to fall and rise again
      if (swr_fail) begin
        fetch_stop_r  <= 1'b1;
        report_stop_r <= 1'b1;
      end
      if (report_stop_r && !i_enable) report_armed_r <= 1'b1;
      if (swr_resume) begin
        report_stop_r  <= 1'b0;
        report_armed_r <= 1'b0;
      end

      // fetch again from the tail once every job in flight has written its status
      if (fetch_stop_r && in_flight_r == 0 && hold_r == HOLD_EMPTY) begin
        fetch_index_r <= tail_r;
        fetch_stop_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_complete_valid <= 1'b0;
      o_qerr_valid <= 1'b0;
    end else begin
      o_complete_valid <= swr_ok;
      o_qerr_valid <= (hold_r == HOLD_FETCH && desc_fail) || swr_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (swr_ok) begin
      o_complete_status <= status_word(tail_result);
      o_complete_index <= entry_r[tail_seq_r].index;
      o_complete_irq <= entry_r[tail_seq_r].irq;
    end
    if (hold_r == HOLD_FETCH && desc_fail) begin
      o_qerr_channel <= 1'b0;
      o_qerr_resp <= i_desc_resp != AXI_RESP_OKAY ? i_desc_resp : hold_resp_r;
      o_qerr_index <= hold_index_r;
      o_qerr_addr <= hold_addr_r;
    end else if (swr_fail) begin
      o_qerr_channel <= 1'b1;
      o_qerr_resp <= i_swr_done_resp;
      o_qerr_index <= tail_r;
      o_qerr_addr <= swr_addr_r;
    end
  end

  assign o_ring_tail = tail_r;
  assign o_busy = in_flight_r != 0 || swr_wait_r;
  assign o_jobs = in_flight_r;

  // the upper half is formed for both carries because a full-width add does not fit the cycle
  function automatic logic [END_W-1:0] range_end(input logic [AXI_ADDR_W-1:0] start,
                                                 input logic [END_W-1:0] length);
    logic [ADDR_HALF_W:0] low;
    logic [END_W-ADDR_HALF_W-1:0] high;
    logic [END_W-ADDR_HALF_W-1:0] high_carry;
    low = {1'b0, start[ADDR_HALF_W-1:0]} + {1'b0, length[ADDR_HALF_W-1:0]};
    high = (END_W - ADDR_HALF_W)'(start[AXI_ADDR_W-1:ADDR_HALF_W]) + length[END_W-1:ADDR_HALF_W];
    high_carry = (END_W - ADDR_HALF_W)'(start[AXI_ADDR_W-1:ADDR_HALF_W]) +
        length[END_W-1:ADDR_HALF_W] + 1'b1;
    return {low[ADDR_HALF_W] ? high_carry : high, low[ADDR_HALF_W-1:0]};
  endfunction

  // assertions
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= 3'(JOBS_IN_FLIGHT));

  a_fetch_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_r == HOLD_EMPTY && fetch_go |-> entry_state_r[fetch_seq_r] == ENTRY_FREE);

  a_result_slot_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> entry_state_r[i_result_slot] == ENTRY_RUN);

  a_status_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_complete_valid |-> o_complete_index == $past(
      tail_r
  ));

  a_status_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swr_valid |-> o_swr_addr == i_ring_base + (AXI_ADDR_W'(tail_r) << DESC_SHIFT));

  a_swr_from_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      swr_start |-> tail_seq_r == fetch_seq_r - SEQ_W'(in_flight_r) - SEQ_W'(fetch_pending));

  a_no_status_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_stop_r |-> !swr_start && in_flight_r != 0);

  a_no_fetch_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dfetch_valid |-> i_enable);

  // a fetch not taken is held until the queue is disabled
  a_dfetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dfetch_valid && !i_dfetch_ready |=> !i_enable || (o_dfetch_valid && $stable(
      o_dfetch_addr
  )));

  // an abort withdraws the offered job, which then ends as aborted
  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> i_abort || (o_job_valid && $stable(
      o_job
  )));

  a_swr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_swr_valid && !i_swr_ready |=> o_swr_valid && $stable(
      o_swr_addr
  ) && $stable(
      o_swr_data
  ));

  a_swr_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swr_done_valid |-> swr_wait_r);

  a_desc_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_valid |-> hold_r == HOLD_FETCH);

  a_job_no_partial_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid |-> resident_r || !source_overlap);

  a_job_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !resident_r && o_job.desc.opcode != OP_POINTWISE |->
      o_job.desc.src[TILE_ALIGN_W-1:0] == '0 && o_job.desc.dst[TILE_ALIGN_W-1:0] == '0);

endmodule
