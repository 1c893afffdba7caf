module bnt_seq_fourstep_batches
  import bnt_pkg::*;
#(
    parameter int unsigned BATCH_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_job_start,
    input logic               i_pass_start,
    input logic               i_pointwise,
    input logic [BATCH_W-1:0] i_batches,
    input logic               i_run,
    input logic               i_stop_loads,
    input logic               i_stop_work,
    input logic               i_drop,
    input logic               i_tables_ok,

    output logic                       o_ld_go,
    output logic                       o_ld_valid,
    output logic                       o_ld_second,
    output logic         [BATCH_W-1:0] o_ld_batch,
    input  logic                       i_ld_ready,
    input  logic                       i_ld_done_valid,
    input  status_code_e               i_ld_done_code,

    output logic o_cmp_go,
    output logic o_cmp_valid,
    output logic o_cmp_buf,
    input  logic i_cmp_ready,
    input  logic i_cmp_done,

    output logic               o_st_go,
    output logic               o_st_valid,
    output logic [BATCH_W-1:0] o_st_batch,
    input  logic               i_st_ready,
    input  logic               i_st_buf,
    input  logic               i_st_read_done,
    input  logic               i_st_done_valid,

    output logic o_computed,
    output logic o_stored,
    output logic o_checked,
    output logic o_cmp_idle,
    output logic o_idle
);

  typedef logic [BATCH_W-1:0] batch_t;

  // batch counters of the current pass
  batch_t       ld_batch_r;
  batch_t       cmp_batch_r;
  batch_t       cmp_count_r;
  batch_t       st_batch_r;
  batch_t       st_count_r;

  // buffer owners
  logic   [1:0] ld_own_r;
  logic   [1:0] data_r;
  logic   [1:0] cmp_own_r;
  logic   [1:0] res_r;
  logic   [1:0] st_own_r;
  logic         ld_done_buf_r;
  logic         ld_half_r;
  logic         read_buf_r;
  logic         cmp_buf_r;
  logic   [2:0] ld_flight_r;
  logic   [1:0] st_flight_r;

  // request valids
  logic         ld_valid_r;
  logic         ld_second_r;
  logic         cmp_valid_r;
  logic         st_valid_r;

  logic         ld_free;
  logic         ld_go;
  logic         ld_fire;
  logic         cmp_go;
  logic         cmp_fire;
  logic         st_go;
  logic         st_fire;
  logic         data_idle;

  // issue conditions
  // A load may only overwrite a buffer whose compute and store reads are over. Once the job
  // drops its results, loaded data that waits for a compute may be overwritten as well.
  assign ld_free = !ld_own_r[ld_batch_r[0]] && !cmp_own_r[ld_batch_r[0]] &&
      !st_own_r[ld_batch_r[0]] && (i_drop || (!data_r[ld_batch_r[0]] && !res_r[ld_batch_r[0]]));
  assign ld_go = i_run && !i_stop_loads && !ld_valid_r && ld_batch_r != i_batches && ld_free;
  assign ld_fire = ld_valid_r && i_ld_ready;

  assign cmp_go = i_run && !i_stop_work && !cmp_valid_r && cmp_own_r == '0 &&
      cmp_batch_r != i_batches && data_r[cmp_batch_r[0]] && i_tables_ok;
  assign cmp_fire = cmp_valid_r && i_cmp_ready;

  assign st_go = i_run && !i_stop_work && !st_valid_r && st_batch_r != i_batches &&
      res_r[st_batch_r[0]];
  assign st_fire = st_valid_r && i_st_ready;

  assign data_idle = !ld_valid_r && ld_own_r == '0 && !cmp_valid_r && cmp_own_r == '0 &&
      !st_valid_r && st_own_r == '0 && st_flight_r == '0;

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
      ld_half_r <= 1'b0;
      read_buf_r <= 1'b0;
      ld_flight_r <= '0;
      st_flight_r <= '0;
    end else begin
      if (i_pass_start) begin
        ld_batch_r  <= '0;
        cmp_batch_r <= '0;
        cmp_count_r <= '0;
        st_batch_r  <= '0;
        st_count_r  <= '0;
      end
      if (i_job_start) begin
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
      // A pointwise batch is loaded once both of its sources are in. An error or a
      // non-canonical element in the first source has stopped computes by then.
      if (i_ld_done_valid && i_pointwise && !ld_half_r) begin
        ld_half_r <= 1'b1;
      end else if (i_ld_done_valid) begin
        ld_half_r <= 1'b0;
        ld_own_r[ld_done_buf_r] <= 1'b0;
        data_r[ld_done_buf_r] <= i_ld_done_code == ST_DONE;
        ld_done_buf_r <= !ld_done_buf_r;
      end
      ld_flight_r <= ld_flight_r + 3'(ld_fire) - 3'(i_ld_done_valid);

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
    if (!i_rst_n) begin
      cmp_buf_r <= 1'b0;
    end else begin
      if (cmp_go) cmp_buf_r <= cmp_batch_r[0];
    end
  end

  // request valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_valid_r  <= 1'b0;
      ld_second_r <= 1'b0;
      cmp_valid_r <= 1'b0;
      st_valid_r  <= 1'b0;
    end else begin
      if (ld_go) ld_valid_r <= 1'b1;
      else if (ld_fire) ld_valid_r <= ld_second_r;
      if (ld_go) ld_second_r <= i_pointwise;
      else if (ld_fire) ld_second_r <= 1'b0;
      if (cmp_go) cmp_valid_r <= 1'b1;
      else if (cmp_fire) cmp_valid_r <= 1'b0;
      if (st_go) st_valid_r <= 1'b1;
      else if (st_fire) st_valid_r <= 1'b0;
    end
  end

  // outputs
  assign o_ld_go = ld_go;
  assign o_ld_valid = ld_valid_r;
  assign o_ld_second = ld_second_r;
  assign o_ld_batch = ld_batch_r;
  assign o_cmp_go = cmp_go;
  assign o_cmp_valid = cmp_valid_r;
  assign o_cmp_buf = cmp_batch_r[0];
  assign o_st_go = st_go;
  assign o_st_valid = st_valid_r;
  assign o_st_batch = st_batch_r;
  assign o_computed = cmp_count_r == i_batches;
  assign o_stored = st_count_r == i_batches;
  assign o_checked = ld_batch_r == i_batches && ld_own_r == '0;
  assign o_cmp_idle = !cmp_valid_r && cmp_own_r == '0;
  assign o_idle = data_idle;

  // assertions
  a_ld_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_valid_r && !i_ld_ready |=> ld_valid_r);

  a_cmp_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_valid_r && !i_cmp_ready |=> cmp_valid_r);

  a_st_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) st_valid_r && !i_st_ready |=> st_valid_r);

  a_load_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_go |-> !ld_own_r[ld_batch_r[0]] && !cmp_own_r[ld_batch_r[0]] &&
      !st_own_r[ld_batch_r[0]]);

  a_compute_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_go |-> data_r[cmp_batch_r[0]] && !ld_own_r[cmp_batch_r[0]] && i_tables_ok);

  a_store_after_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_go |-> res_r[st_batch_r[0]] && !cmp_own_r[st_batch_r[0]]);

  a_pass_after_stores :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_go && ld_batch_r == '0 |-> st_flight_r == '0 && !st_valid_r && st_own_r == '0);

  a_ld_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ld_done_valid |-> ld_flight_r != '0 && ld_own_r[ld_done_buf_r]);

  a_cmp_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmp_done |-> cmp_own_r[cmp_buf_r] && !cmp_valid_r);

  a_read_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_read_done |-> st_own_r[read_buf_r] && !(st_valid_r && i_st_buf == read_buf_r));

  a_st_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_st_done_valid |-> st_flight_r != '0);

  a_pointwise_both_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmp_go |-> !(ld_half_r && ld_done_buf_r == cmp_batch_r[0]));

  a_second_load_pointwise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ld_second_r |-> i_pointwise && ld_valid_r);

  a_pass_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pass_start |-> !ld_go && !cmp_go && !st_go);

endmodule
