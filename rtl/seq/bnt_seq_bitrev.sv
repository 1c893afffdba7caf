module bnt_seq_bitrev
  import bnt_pkg::*;
#(
    parameter int unsigned  LOG_ONCHIP = 12,
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned  FIELD_W    = 256,
    // verilator lint_on UNUSEDPARAM
    parameter logic [255:0] MODULUS    = BLS_P,
    parameter int unsigned  MAX_LOG_N  = max_log_n(MODULUS, LOG_ONCHIP)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [  JOB_ID_W-1:0] i_slot,
    input logic [   LOG_N_W-1:0] i_log_n,
    input logic [AXI_ADDR_W-1:0] i_src,
    input logic [AXI_ADDR_W-1:0] i_dst,
    input logic                  i_check,
    input logic                  i_stop,

    output logic        o_busy,
    output logic        o_done,
    output job_status_t o_status,

    output logic      o_ld_valid,
    output dma_req_t  o_ld,
    input  logic      i_ld_ready,
    input  logic      i_ld_done_valid,
    input  dma_done_t i_ld_done,

    output logic      o_st_valid,
    output dma_req_t  o_st,
    input  logic      i_st_ready,
    input  logic      i_st_read_done,
    input  logic      i_st_done_valid,
    input  dma_done_t i_st_done
);

  // two groups of 2^GROUP_LOG rows of 2^GROUP_LOG elements fit one buffer
  localparam int unsigned GROUP_LOG = LOG_ONCHIP >= 7 ? 3 : (LOG_ONCHIP >= 5 ? 2 : 1);
  localparam int unsigned SLOT_LOG = LOG_ONCHIP - 2 * GROUP_LOG;
  localparam int unsigned SLOTS = 1 << SLOT_LOG;
  localparam int unsigned MIDDLE_W =
      (MAX_LOG_N > LOG_ONCHIP ? MAX_LOG_N : LOG_ONCHIP + 1) - 2 * GROUP_LOG;
  localparam int unsigned GROUP_BYTES_LOG = GROUP_LOG + $clog2(SLOT_BYTES);
  localparam int unsigned LD = 0;
  localparam int unsigned ST = 1;
  // loads and stores in flight, each with its buffer, slot and batch end
  localparam int unsigned FLIGHT = 8;
  localparam int unsigned FLIGHT_W = $clog2(FLIGHT + 1);

  typedef enum logic [1:0] {
    BR_IDLE,
    BR_SETUP,
    BR_RUN,
    BR_REPORT
  } br_state_e;

  typedef logic [MIDDLE_W-1:0] middle_t;
  typedef logic [SLOT_LOG-1:0] slot_t;

  typedef struct packed {
    logic  buf_sel;
    slot_t slot;
    logic  close;
  } flight_t;

  // job
  br_state_e state_r;
  logic [JOB_ID_W-1:0] job_slot_r;
  logic [LOG_N_W-1:0] log_n_r;
  logic check_r;
  logic [1:0][AXI_ADDR_W-1:0] base_r;
  middle_t middle_last_r;
  middle_t middle_step_r;

  // unit scans, the store side replays the load side
  middle_t [1:0] scan_middle_r;
  middle_t [1:0] scan_high_r;
  logic [1:0] scan_part_r;
  slot_t [1:0] scan_slot_r;
  logic [1:0] scan_buf_r;
  logic [1:0] scan_end_r;
  middle_t [1:0] scan_rev;
  logic [1:0] scan_skip;
  logic [1:0] scan_unit_end;
  logic [1:0] scan_close;
  logic [1:0] scan_step;

  // groups picked by the scans
  logic [1:0] pick_valid_r;
  middle_t [1:0] pick_group_r;
  slot_t [1:0] pick_slot_r;
  logic [1:0] pick_buf_r;
  logic [1:0] pick_close_r;
  logic [1:0] pick_take;

  // requests
  logic [1:0] req_valid_r;
  dma_req_t [1:0] req_r;
  flight_t [1:0] req_flight_r;
  logic [1:0] go;
  logic [1:0] fire;

  // buffers: busy from the first load of a batch until the last store read of it
  logic [1:0] busy_r;
  logic [1:0] loaded_r;
  logic [1:0][FLIGHT_W-1:0] reads_left_r;
  logic [FLIGHT_W-1:0] ld_flight_r;
  logic [FLIGHT_W-1:0] st_flight_r;
  flight_t ld_head;
  flight_t read_head;
  logic ld_fifo_empty;
  logic ld_fifo_full;
  logic read_fifo_empty;
  logic read_fifo_full;

  // outcome
  logic stop_r;
  logic axi_err_r;
  logic drop_r;
  job_status_t axi_status_r;
  logic [INDEX_W-1:0] nc_index_r;
  logic done_r;
  job_status_t status_r;

  logic run;
  logic halt;
  logic ld_error;
  logic st_error;
  logic keep_ld_error;
  logic keep_st_error;
  logic ld_nc;
  logic ld_ok;
  logic drained;
  logic checked;
  logic complete;
  logic finish;
  job_status_t final_status;

  function automatic middle_t reverse(input middle_t x);
    middle_t r;
    for (int unsigned i = 0; i < MIDDLE_W; i++) r[i] = x[MIDDLE_W-1-i];
    return r;
  endfunction

  assign run  = state_r == BR_RUN;
  assign halt = stop_r || i_stop || axi_err_r;

  // job sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BR_IDLE;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        BR_IDLE:  if (i_start) state_r <= BR_SETUP;
        BR_SETUP: state_r <= BR_RUN;
        BR_RUN:   if (finish) state_r <= BR_REPORT;
        BR_REPORT: begin
          state_r <= BR_IDLE;
          done_r  <= 1'b1;
        end
        default:  state_r <= BR_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_n_r <= '0;
      check_r <= 1'b0;
      middle_last_r <= '0;
      middle_step_r <= '0;
    end else begin
      if (i_start && state_r == BR_IDLE) begin
        log_n_r <= i_log_n;
        check_r <= i_check;
      end
      // m runs over log_n - 2 * GROUP_LOG bits, scan_high_r holds it at the top of the field
      if (state_r == BR_SETUP) begin
        middle_last_r <= ~(~middle_t'(0) << (log_n_r - LOG_N_W'(2 * GROUP_LOG)));
        middle_step_r <= middle_t'(1) << (LOG_N_W'(MIDDLE_W + 2 * GROUP_LOG) - log_n_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && state_r == BR_IDLE) begin
      job_slot_r <= i_slot;
      base_r[LD] <= i_src;
      base_r[ST] <= i_dst;
    end
    if (state_r == BR_RUN && finish) status_r <= final_status;
  end

  // Unit scans: m goes up, every m above its reverse is skipped, and a unit is m and rev(m).
  // A batch closes when fewer than two slots remain, so it only ever holds whole units.
  for (genvar channel = 0; channel < 2; channel++) begin : g_scan
    assign scan_rev[channel] = reverse(scan_high_r[channel]);
    assign scan_skip[channel] = !scan_part_r[channel] && scan_rev[channel] < scan_middle_r[channel];
    assign scan_unit_end[channel] = scan_part_r[channel] ||
        scan_rev[channel] == scan_middle_r[channel];
    assign scan_close[channel] = scan_unit_end[channel] &&
        ((scan_slot_r[channel] | slot_t'(1)) == slot_t'(SLOTS - 1) ||
         scan_middle_r[channel] == middle_last_r);
    assign scan_step[channel] = run && !halt && !scan_end_r[channel] &&
        (!pick_valid_r[channel] || pick_take[channel]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        scan_middle_r[channel] <= '0;
        scan_high_r[channel]   <= '0;
        scan_part_r[channel]   <= 1'b0;
        scan_slot_r[channel]   <= '0;
        scan_buf_r[channel]    <= 1'b0;
        scan_end_r[channel]    <= 1'b1;
        pick_valid_r[channel]  <= 1'b0;
        pick_slot_r[channel]   <= '0;
        pick_buf_r[channel]    <= 1'b0;
        pick_close_r[channel]  <= 1'b0;
      end else if (state_r == BR_SETUP) begin
        scan_middle_r[channel] <= '0;
        scan_high_r[channel]   <= '0;
        scan_part_r[channel]   <= 1'b0;
        scan_slot_r[channel]   <= '0;
        scan_buf_r[channel]    <= 1'b0;
        scan_end_r[channel]    <= 1'b0;
        pick_valid_r[channel]  <= 1'b0;
      end else begin
        if (pick_take[channel]) pick_valid_r[channel] <= 1'b0;
        if (scan_step[channel]) begin
          if (scan_skip[channel] || scan_unit_end[channel]) begin
            scan_middle_r[channel] <= scan_middle_r[channel] + 1'b1;
            scan_high_r[channel]   <= scan_high_r[channel] + middle_step_r;
            scan_part_r[channel]   <= 1'b0;
          end else begin
            scan_part_r[channel] <= 1'b1;
          end
          if (!scan_skip[channel]) begin
            pick_valid_r[channel] <= 1'b1;
            // the load side reads group m into the first slot of the unit, the store side
            // writes that slot to group rev(m)
            pick_group_r[channel] <= (scan_part_r[channel] ^ (channel == ST)) ?
                scan_rev[channel] : scan_middle_r[channel];
            pick_slot_r[channel] <= scan_slot_r[channel];
            pick_buf_r[channel] <= scan_buf_r[channel];
            pick_close_r[channel] <= scan_close[channel];
            scan_slot_r[channel] <= scan_close[channel] ? '0 : scan_slot_r[channel] + 1'b1;
            if (scan_close[channel]) scan_buf_r[channel] <= !scan_buf_r[channel];
            if (scan_unit_end[channel] && scan_middle_r[channel] == middle_last_r) begin
              scan_end_r[channel] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // issue conditions
  // After a non-canonical element the stores stop and the loads go on through the check, so a
  // load then waits only for the store reads of its buffer that are already under way.
  assign go[LD] = run && !halt && pick_valid_r[LD] && !req_valid_r[LD] && !ld_fifo_full &&
      (drop_r ? reads_left_r[pick_buf_r[LD]] == '0 &&
       !(req_valid_r[ST] && req_r[ST].buf_sel == pick_buf_r[LD]) :
       pick_slot_r[LD] != '0 || !busy_r[pick_buf_r[LD]]);
  assign go[ST] = run && !halt && !drop_r && pick_valid_r[ST] && !req_valid_r[ST] &&
      !read_fifo_full && loaded_r[pick_buf_r[ST]];
  assign pick_take = go;
  assign fire = {req_valid_r[ST] && i_st_ready, req_valid_r[LD] && i_ld_ready};

  // group requests, one address add per register and cycle
  for (genvar channel = 0; channel < 2; channel++) begin : g_request
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_valid_r[channel] <= 1'b0;
      end else if (go[channel]) begin
        req_valid_r[channel] <= 1'b1;
      end else if (fire[channel]) begin
        req_valid_r[channel] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (go[channel]) begin
        req_r[channel] <= '0;
        req_r[channel].slot <= job_slot_r;
        req_r[channel].addr <= addr_add(
            base_r[channel], AXI_ADDR_W'(pick_group_r[channel]) << GROUP_BYTES_LOG
        );
        req_r[channel].log_n <= LOG_N_W'(2 * GROUP_LOG);
        req_r[channel].buf_sel <= pick_buf_r[channel];
        req_r[channel].bitrev <= channel == ST;
        req_r[channel].tile <= 1'b1;
        req_r[channel].log_rows <= LOG_N_W'(GROUP_LOG);
        req_r[channel].log_pitch <= log_n_r - LOG_N_W'(GROUP_LOG);
        req_r[channel].tile_shrink <= 2'(TILE_LOG_W - GROUP_LOG);
        req_r[channel].spad_base <= SPAD_BASE_W'(pick_slot_r[channel]) << (2 * GROUP_LOG);
        req_r[channel].index_base <= INDEX_W'(pick_group_r[channel]) << GROUP_LOG;
        req_flight_r[channel] <= '{
            buf_sel: pick_buf_r[channel],
            slot: pick_slot_r[channel],
            close: pick_close_r[channel]
        };
      end
    end
  end

  assign o_ld_valid = req_valid_r[LD];
  assign o_ld = req_r[LD];
  assign o_st_valid = req_valid_r[ST];
  assign o_st = req_r[ST];

  // loads and store reads complete in request order
  bnt_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(FLIGHT)
  ) u_loads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fire[LD]),
      .i_data (req_flight_r[LD]),
      .i_pop  (i_ld_done_valid),
      .o_data (ld_head),
      .o_empty(ld_fifo_empty),
      .o_full (ld_fifo_full)
  );

  bnt_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(FLIGHT)
  ) u_reads (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fire[ST]),
      .i_data (req_flight_r[ST]),
      .i_pop  (i_st_read_done),
      .o_data (read_head),
      .o_empty(read_fifo_empty),
      .o_full (read_fifo_full)
  );

  // outcomes of the done events
  assign ld_error = i_ld_done_valid && i_ld_done.status.code == ST_AXI_ERROR;
  assign st_error = i_st_done_valid && i_st_done.status.code == ST_AXI_ERROR;

  // the error whose response arrived first wins over one that completed first
  assign keep_ld_error = ld_error && (i_ld_done.first_error ||
      (!axi_err_r && !(st_error && i_st_done.first_error)));
  assign keep_st_error = st_error && !keep_ld_error && (i_st_done.first_error || !axi_err_r);
  assign ld_nc = i_ld_done_valid && check_r && i_ld_done.status.code == ST_NON_CANONICAL;
  assign ld_ok = i_ld_done_valid && !ld_error && !ld_nc;

  // batches and buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      loaded_r <= '0;
      reads_left_r <= '0;
      ld_flight_r <= '0;
      st_flight_r <= '0;
    end else begin
      if (state_r == BR_SETUP) begin
        busy_r   <= '0;
        loaded_r <= '0;
      end
      if (go[LD] && pick_slot_r[LD] == '0) busy_r[pick_buf_r[LD]] <= 1'b1;
      if (ld_ok && ld_head.close && !drop_r) loaded_r[ld_head.buf_sel] <= 1'b1;
      // the store side may reach the next batch of a buffer before its reads are done
      if (go[ST] && pick_close_r[ST]) loaded_r[pick_buf_r[ST]] <= 1'b0;
      if (i_st_read_done && read_head.close) busy_r[read_head.buf_sel] <= 1'b0;
      for (int unsigned b = 0; b < 2; b++) begin
        reads_left_r[b] <= reads_left_r[b] +
            FLIGHT_W'(fire[ST] && req_flight_r[ST].buf_sel == b[0]) -
            FLIGHT_W'(i_st_read_done && read_head.buf_sel == b[0]);
      end
      ld_flight_r <= ld_flight_r + FLIGHT_W'(fire[LD]) - FLIGHT_W'(i_ld_done_valid);
      st_flight_r <= st_flight_r + FLIGHT_W'(fire[ST]) - FLIGHT_W'(i_st_done_valid);
    end
  end

  // first AXI error, lowest non-canonical index, stop request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
      axi_err_r <= 1'b0;
      drop_r <= 1'b0;
    end else if (i_start && state_r == BR_IDLE) begin
      stop_r <= i_stop;
      axi_err_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      if (i_stop && state_r != BR_IDLE) stop_r <= 1'b1;
      if (ld_error || st_error) axi_err_r <= 1'b1;
      if (ld_nc) drop_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep_ld_error) axi_status_r <= i_ld_done.status;
    else if (keep_st_error) axi_status_r <= i_st_done.status;
    if (ld_nc && (!drop_r || i_ld_done.status.index < nc_index_r)) begin
      nc_index_r <= i_ld_done.status.index;
    end
  end

  // end of the pass once nothing is in flight
  assign drained  = !req_valid_r[LD] && !req_valid_r[ST] && ld_flight_r == '0 && st_flight_r == '0;
  assign checked  = scan_end_r[LD] && !pick_valid_r[LD] && ld_flight_r == '0 && !req_valid_r[LD];
  assign complete = scan_end_r[ST] && !pick_valid_r[ST] && !drop_r && !axi_err_r;
  assign finish   = run && drained && (halt || (drop_r && checked) || complete);

  always_comb begin
    final_status = '0;
    if (axi_err_r) begin
      final_status = axi_status_r;
    end else if (drop_r && checked) begin
      final_status.code  = ST_NON_CANONICAL;
      final_status.index = nc_index_r;
    end else if (complete) begin
      final_status.code = ST_DONE;
    end else begin
      final_status.code = ST_ABORTED;
    end
  end

  assign o_busy   = state_r != BR_IDLE;
  assign o_done   = done_r;
  assign o_status = status_r;

`ifndef SYNTHESIS
  // slots holding loaded data that its store has not read yet
  logic [1:0][SLOTS-1:0] slot_data_r;
  logic [1:0][SLOTS-1:0] slot_loaded_r;
  logic [1:0][SLOTS-1:0] slot_reading_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == BR_SETUP) begin
      slot_data_r <= '0;
      slot_loaded_r <= '0;
      slot_reading_r <= '0;
    end else begin
      if (fire[LD]) begin
        slot_data_r[req_flight_r[LD].buf_sel][req_flight_r[LD].slot]   <= 1'b1;
        slot_loaded_r[req_flight_r[LD].buf_sel][req_flight_r[LD].slot] <= 1'b0;
      end
      if (ld_ok) slot_loaded_r[ld_head.buf_sel][ld_head.slot] <= 1'b1;
      if (fire[ST]) slot_reading_r[req_flight_r[ST].buf_sel][req_flight_r[ST].slot] <= 1'b1;
      if (i_st_read_done) begin
        slot_data_r[read_head.buf_sel][read_head.slot] <= 1'b0;
        slot_loaded_r[read_head.buf_sel][read_head.slot] <= 1'b0;
        slot_reading_r[read_head.buf_sel][read_head.slot] <= 1'b0;
      end
    end
  end

  a_load_after_store_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire[LD] |-> !slot_reading_r[req_flight_r[LD].buf_sel][req_flight_r[LD].slot] &&
      (drop_r || !slot_data_r[req_flight_r[LD].buf_sel][req_flight_r[LD].slot]));

  a_store_after_batch_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire[ST] |-> slot_loaded_r[req_flight_r[ST].buf_sel][req_flight_r[ST].slot]);
`endif

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == BR_IDLE && i_log_n > LOG_N_W'(LOG_ONCHIP) &&
      i_log_n <= LOG_N_W'(MAX_LOG_N));

  a_ld_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ld_valid && !i_ld_ready |=> o_ld_valid && $stable(
      o_ld
  ));

  a_st_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_valid && !i_st_ready |=> o_st_valid && $stable(
      o_st
  ));

  a_store_after_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go[ST] |-> loaded_r[pick_buf_r[ST]] && !drop_r);

  a_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go[LD] && pick_slot_r[LD] == '0 && !drop_r |-> !busy_r[pick_buf_r[LD]] &&
      reads_left_r[pick_buf_r[LD]] == '0);

  a_ld_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ld_done_valid |-> !ld_fifo_empty && ld_flight_r != '0);

  a_read_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_st_read_done |-> !read_fifo_empty && reads_left_r[read_head.buf_sel] != '0);

  a_st_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_st_done_valid |-> st_flight_r != '0);

  a_done_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ld_done_valid |-> i_ld_done.slot == job_slot_r) and
      (i_st_done_valid |-> i_st_done.slot == job_slot_r));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

endmodule
