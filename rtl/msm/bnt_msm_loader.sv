module bnt_msm_loader
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned                 FIELD_W        = MSM_MAX_W,
    parameter logic        [MSM_MAX_W-1:0] MODULUS        = BLS_BASE_Q,
    parameter logic        [ SCALAR_W-1:0] SCALAR_MODULUS = BLS_SCALAR_R
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [   MSM_N_W-1:0] i_n,
    input logic [AXI_ADDR_W-1:0] i_points,
    input logic [AXI_ADDR_W-1:0] i_scalars,
    input logic                  i_abort,

    output logic       o_chunk_valid,
    input  logic       i_chunk_ready,
    output chunk_req_t o_chunk,

    input logic        i_beat_valid,
    input chunk_beat_t i_beat,

    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [MSM_INDEX_W-1:0] o_index,
    output logic [    FIELD_W-1:0] o_x,
    output logic [    FIELD_W-1:0] o_y,
    output logic                   o_inf,
    output logic [   SCALAR_W-1:0] o_scalar,

    output logic                   o_bad_valid,
    output logic [MSM_INDEX_W-1:0] o_bad_index,
    output logic                   o_bad_point,
    output logic                   o_bad_scalar,

    output logic o_done,
    output logic o_idle
);

  localparam int unsigned ITEMS = CHUNK_SLOTS * CHUNK_POINTS;
  localparam int unsigned ITEM_W = $clog2(ITEMS);
  localparam int unsigned SLOT_ITEM_W = $clog2(CHUNK_POINTS);
  localparam int unsigned SCALAR_ENTRIES = CHUNK_SLOTS * CHUNK_SCALAR_BEATS;
  localparam int unsigned SCALAR_ENTRY_W = $clog2(SCALAR_ENTRIES);
  localparam int unsigned SCALAR_BEAT_W = $clog2(CHUNK_SCALAR_BEATS);
  localparam int unsigned REQ_BEATS_W = CHUNK_BEAT_W + 1;
  localparam int unsigned OUTSTANDING_W = $clog2(
      CHUNK_SLOTS * (CHUNK_SCALAR_BEATS + CHUNK_POINT_BEATS) + 1
  ) + 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OCCUPANCY_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CHUNK_SCALAR_BYTES = CHUNK_POINTS * SCALAR_BYTES;
  localparam int unsigned CHUNK_POINT_BYTES = CHUNK_POINTS * POINT_BYTES;

  // compares against the moduli run on 32-bit limbs, combined in the next cycle
  localparam int unsigned LIMB_W = 32;
  localparam int unsigned FIELD_LIMBS = (FIELD_W + LIMB_W - 1) / LIMB_W;
  localparam int unsigned SCALAR_LIMBS = SCALAR_W / LIMB_W;
  localparam int unsigned BEAT_LIMBS = AXI_DATA_W / LIMB_W;
  localparam logic [FIELD_LIMBS*LIMB_W-1:0] FIELD_LIMIT = (FIELD_LIMBS * LIMB_W)'(MODULUS);

  localparam int unsigned OUT_W = MSM_INDEX_W + 1 + 2 * FIELD_W + SCALAR_W;

  typedef struct packed {
    logic [MSM_INDEX_W-1:0] index;
    logic                   infinity;
    logic [FIELD_W-1:0]     x;
    logic [FIELD_W-1:0]     y;
    logic [SCALAR_W-1:0]    scalar;
  } item_t;

  // bits of a point beat outside its coordinate, and outside the infinity flag in beat 0
  function automatic logic [AXI_DATA_W-1:0] reserved_mask(input logic y_beat);
    logic [AXI_DATA_W-1:0] mask;
    mask = '1;
    mask[FIELD_W-1:0] = '0;
    if (!y_beat) mask[POINT_INF_BIT] = 1'b0;
    return mask;
  endfunction

  // a value not below the limit, from its limb compares, low limb first
  function automatic logic limbs_ge(input logic [FIELD_LIMBS-1:0] gt,
                                    input logic [FIELD_LIMBS-1:0] eq);
    logic ge;
    ge = 1'b1;
    for (int limb = 0; limb < FIELD_LIMBS; limb++) ge = gt[limb] | (eq[limb] & ge);
    return ge;
  endfunction

  function automatic logic scalar_limbs_ge(input logic [SCALAR_LIMBS-1:0] gt,
                                           input logic [SCALAR_LIMBS-1:0] eq);
    logic ge;
    ge = 1'b1;
    for (int limb = 0; limb < SCALAR_LIMBS; limb++) ge = gt[limb] | (eq[limb] & ge);
    return ge;
  endfunction

  // pass state
  logic pass_active_r;
  logic aborting_r;
  logic stopped_r;

  // chunk requests, scalars then points of each chunk
  logic req_valid_r;
  chunk_req_t req_r;
  logic req_points_next_r;
  logic [CHUNK_SLOT_W-1:0] next_slot_r;
  logic [MSM_N_W-1:0] items_left_r;
  logic [AXI_ADDR_W-1:0] scalar_addr_r;
  logic [AXI_ADDR_W-1:0] point_addr_r;
  logic [CHUNK_SLOTS-1:0] slot_busy_r;
  logic req_free;
  logic last_chunk;
  logic [SLOT_ITEM_W:0] chunk_items;
  logic load_scalars;
  logic load_points;
  logic req_hs;

  assign req_free = !req_valid_r || i_chunk_ready;
  assign last_chunk = items_left_r <= MSM_N_W'(CHUNK_POINTS);
  assign chunk_items = last_chunk ? items_left_r[SLOT_ITEM_W:0] : (SLOT_ITEM_W + 1)'(CHUNK_POINTS);
  assign load_scalars = req_free && pass_active_r && !aborting_r && items_left_r != '0 &&
      !req_points_next_r && !slot_busy_r[next_slot_r];
  assign load_points = req_free && !aborting_r && req_points_next_r;
  assign req_hs = req_valid_r && i_chunk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r       <= 1'b0;
      req_points_next_r <= 1'b0;
      items_left_r      <= '0;
    end else begin
      if (load_scalars || load_points) req_valid_r <= 1'b1;
      else if (i_chunk_ready) req_valid_r <= 1'b0;

      if (i_start) begin
        req_points_next_r <= 1'b0;
        items_left_r      <= i_n;
      end else if (load_scalars) begin
        req_points_next_r <= 1'b1;
      end else if (load_points) begin
        req_points_next_r <= 1'b0;
        items_left_r      <= last_chunk ? '0 : items_left_r - MSM_N_W'(CHUNK_POINTS);
      end else if (aborting_r) begin
        req_points_next_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      next_slot_r   <= '0;
      scalar_addr_r <= i_scalars;
      point_addr_r  <= i_points;
    end else if (load_points) begin
      next_slot_r   <= next_slot_r + 1'b1;
      scalar_addr_r <= addr_add(scalar_addr_r, AXI_ADDR_W'(CHUNK_SCALAR_BYTES));
      point_addr_r  <= addr_add(point_addr_r, AXI_ADDR_W'(CHUNK_POINT_BYTES));
    end

    if (load_scalars) begin
      req_r <= '{
          addr: scalar_addr_r,
          beats: REQ_BEATS_W'((chunk_items + 1'b1) >> 1),
          slot: next_slot_r,
          kind: CHUNK_SCALARS
      };
    end else if (load_points) begin
      req_r <= '{
          addr: point_addr_r,
          beats: REQ_BEATS_W'(chunk_items) << 1,
          slot: next_slot_r,
          kind: CHUNK_POINTS_KIND
      };
    end
  end

  assign o_chunk_valid = req_valid_r;
  assign o_chunk = req_r;

  // beats requested and not yet returned
  logic [OUTSTANDING_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else begin
      outstanding_r <= outstanding_r + (req_hs ? OUTSTANDING_W'(req_r.beats) : '0) -
          OUTSTANDING_W'(i_beat_valid);
    end
  end

  // beats go to the coordinate and scalar RAMs as they arrive
  logic keep_beat;
  logic x_we;
  logic y_we;
  logic scalar_we;
  logic [ITEM_W-1:0] beat_item;
  logic [SCALAR_ENTRY_W-1:0] beat_entry;

  assign keep_beat = i_beat_valid && !aborting_r;
  assign x_we = keep_beat && i_beat.kind == CHUNK_POINTS_KIND && !i_beat.beat[0];
  assign y_we = keep_beat && i_beat.kind == CHUNK_POINTS_KIND && i_beat.beat[0];
  assign scalar_we = keep_beat && i_beat.kind == CHUNK_SCALARS;
  assign beat_item = {i_beat.slot, i_beat.beat[SLOT_ITEM_W:1]};
  assign beat_entry = {i_beat.slot, i_beat.beat[SCALAR_BEAT_W-1:0]};

  // limb compares of the arriving beat
  logic [FIELD_LIMBS*LIMB_W-1:0] beat_field;
  logic [AXI_DATA_W-1:0] beat_reserved;
  logic check_valid_r;
  logic [CHUNK_SLOT_W-1:0] check_slot_r;
  chunk_kind_e check_kind_r;
  logic [CHUNK_BEAT_W-1:0] check_beat_r;
  logic check_error_r;
  logic check_inf_r;
  logic [FIELD_LIMBS-1:0] field_gt_r;
  logic [FIELD_LIMBS-1:0] field_eq_r;
  logic [FIELD_LIMBS-1:0] field_nonzero_r;
  logic [BEAT_LIMBS-1:0] reserved_nonzero_r;
  logic [1:0][SCALAR_LIMBS-1:0] scalar_gt_r;
  logic [1:0][SCALAR_LIMBS-1:0] scalar_eq_r;

  assign beat_field = (FIELD_LIMBS * LIMB_W)'(i_beat.data[FIELD_W-1:0]);
  assign beat_reserved = i_beat.data & reserved_mask(i_beat.beat[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_valid_r <= 1'b0;
    else check_valid_r <= keep_beat;
  end

  always_ff @(posedge i_clk) begin
    if (keep_beat) begin
      check_slot_r  <= i_beat.slot;
      check_kind_r  <= i_beat.kind;
      check_beat_r  <= i_beat.beat;
      check_error_r <= i_beat.error;
      check_inf_r   <= i_beat.data[POINT_INF_BIT];
      for (int limb = 0; limb < FIELD_LIMBS; limb++) begin
        field_gt_r[limb] <= beat_field[limb*LIMB_W+:LIMB_W] > FIELD_LIMIT[limb*LIMB_W+:LIMB_W];
        field_eq_r[limb] <= beat_field[limb*LIMB_W+:LIMB_W] == FIELD_LIMIT[limb*LIMB_W+:LIMB_W];
        field_nonzero_r[limb] <= beat_field[limb*LIMB_W+:LIMB_W] != '0;
      end
      for (int limb = 0; limb < BEAT_LIMBS; limb++) begin
        reserved_nonzero_r[limb] <= beat_reserved[limb*LIMB_W+:LIMB_W] != '0;
      end
      for (int half = 0; half < 2; half++) begin
        for (int limb = 0; limb < SCALAR_LIMBS; limb++) begin
          scalar_gt_r[half][limb] <= i_beat.data[half*SCALAR_W+limb*LIMB_W+:LIMB_W] >
              SCALAR_MODULUS[limb*LIMB_W+:LIMB_W];
          scalar_eq_r[half][limb] <= i_beat.data[half*SCALAR_W+limb*LIMB_W+:LIMB_W] ==
              SCALAR_MODULUS[limb*LIMB_W+:LIMB_W];
        end
      end
    end
  end

  // check results, one flag set per item and beat
  logic field_ge;
  logic field_nonzero;
  logic reserved_nonzero;
  logic [1:0] scalar_ge;
  logic [ITEM_W-1:0] check_item;
  logic [SCALAR_ENTRY_W-1:0] check_entry;
  logic check_x;
  logic check_y;
  logic check_scalars;

  assign field_ge = limbs_ge(field_gt_r, field_eq_r);
  assign field_nonzero = |field_nonzero_r;
  assign reserved_nonzero = |reserved_nonzero_r;
  assign scalar_ge[0] = scalar_limbs_ge(scalar_gt_r[0], scalar_eq_r[0]);
  assign scalar_ge[1] = scalar_limbs_ge(scalar_gt_r[1], scalar_eq_r[1]);
  assign check_item = {check_slot_r, check_beat_r[SLOT_ITEM_W:1]};
  assign check_entry = {check_slot_r, check_beat_r[SCALAR_BEAT_W-1:0]};
  assign check_x = check_valid_r && !aborting_r && check_kind_r == CHUNK_POINTS_KIND &&
      !check_beat_r[0];
  assign check_y = check_valid_r && !aborting_r && check_kind_r == CHUNK_POINTS_KIND &&
      check_beat_r[0];
  assign check_scalars = check_valid_r && !aborting_r && check_kind_r == CHUNK_SCALARS;

  logic [ITEMS-1:0] inf_r;
  logic [ITEMS-1:0] x_bad_r;
  logic [ITEMS-1:0] x_error_r;
  logic [ITEMS-1:0] y_bad_r;
  logic [ITEMS-1:0] y_nonzero_r;
  logic [ITEMS-1:0] y_error_r;
  logic [ITEMS-1:0] scalar_bad_r;
  logic [SCALAR_ENTRIES-1:0] scalar_error_r;

  always_ff @(posedge i_clk) begin
    if (check_x) begin
      inf_r[check_item]     <= check_inf_r;
      x_bad_r[check_item]   <= field_ge || reserved_nonzero || (check_inf_r && field_nonzero);
      x_error_r[check_item] <= check_error_r;
    end
    if (check_y) begin
      y_bad_r[check_item]     <= field_ge || reserved_nonzero;
      y_nonzero_r[check_item] <= field_nonzero;
      y_error_r[check_item]   <= check_error_r;
    end
    if (check_scalars) begin
      scalar_bad_r[{check_entry, 1'b0}] <= scalar_ge[0];
      scalar_bad_r[{check_entry, 1'b1}] <= scalar_ge[1];
      scalar_error_r[check_entry]       <= check_error_r;
    end
  end

  // release in index order
  logic [MSM_INDEX_W-1:0] rel_index_r;
  logic [MSM_INDEX_W-1:0] rel_next_r;
  logic [MSM_N_W-1:0] rel_left_r;
  logic rel_more_r;
  logic rel_last_r;
  logic slot_done_r;
  logic [CHUNK_SLOT_W-1:0] done_slot_r;
  logic [ITEMS-1:0] x_arrived_r;
  logic [ITEMS-1:0] y_arrived_r;
  logic [SCALAR_ENTRIES-1:0] scalar_arrived_r;
  logic [OCCUPANCY_W-1:0] occupancy_r;
  logic [ITEM_W-1:0] rel_item;
  logic [ITEM_W-1:0] next_item;
  logic [CHUNK_SLOT_W-1:0] rel_slot;
  logic item_arrived;
  logic next_arrived;
  logic rel_ready_r;
  logic issue;
  logic slot_done;

  assign rel_item = rel_index_r[ITEM_W-1:0];
  assign next_item = rel_next_r[ITEM_W-1:0];
  assign rel_slot = rel_item[ITEM_W-1:SLOT_ITEM_W];
  assign item_arrived = x_arrived_r[rel_item] && y_arrived_r[rel_item] &&
      scalar_arrived_r[rel_item[ITEM_W-1:1]];
  assign next_arrived = x_arrived_r[next_item] && y_arrived_r[next_item] &&
      scalar_arrived_r[next_item[ITEM_W-1:1]];
  assign issue = pass_active_r && !aborting_r && !stopped_r && rel_more_r && rel_ready_r &&
      occupancy_r < OCCUPANCY_W'(OUT_DEPTH);

  // The arrival of the item released next is registered, for the current index or, after an
  // issue, the next one, to keep the 128-bit selects off the issue fan-out. An item whose last
  // beat is checked in this cycle is released a cycle later. The slot that a done item clears
  // is never the slot of either index, so a registered arrival cannot be stale.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) rel_ready_r <= 1'b0;
    else rel_ready_r <= issue ? next_arrived : item_arrived;
  end
  assign slot_done = issue && (rel_item[SLOT_ITEM_W-1:0] == '1 || rel_last_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_arrived_r      <= '0;
      y_arrived_r      <= '0;
      scalar_arrived_r <= '0;
      slot_busy_r      <= '0;
      rel_left_r       <= '0;
      rel_more_r       <= 1'b0;
      rel_last_r       <= 1'b0;
      slot_done_r      <= 1'b0;
    end else if (i_start) begin
      x_arrived_r      <= '0;
      y_arrived_r      <= '0;
      scalar_arrived_r <= '0;
      slot_busy_r      <= '0;
      rel_left_r       <= i_n;
      rel_more_r       <= i_n != '0;
      rel_last_r       <= i_n == MSM_N_W'(1);
      slot_done_r      <= 1'b0;
    end else begin
      if (check_x) x_arrived_r[check_item] <= 1'b1;
      if (check_y) y_arrived_r[check_item] <= 1'b1;
      if (check_scalars) scalar_arrived_r[check_entry] <= 1'b1;
      if (load_scalars) slot_busy_r[next_slot_r] <= 1'b1;
      if (issue) begin
        rel_left_r <= rel_left_r - 1'b1;
        rel_more_r <= !rel_last_r;
        rel_last_r <= rel_left_r == MSM_N_W'(2);
      end

      // The slot is cleared a cycle after its last item issues, to keep the issue decision off
      // the wide clear. Its every beat has arrived, so no check can set its bits again, and the
      // next issue is in another slot.
      slot_done_r <= slot_done;
      if (slot_done_r) begin
        x_arrived_r[done_slot_r*CHUNK_POINTS+:CHUNK_POINTS] <= '0;
        y_arrived_r[done_slot_r*CHUNK_POINTS+:CHUNK_POINTS] <= '0;
        scalar_arrived_r[done_slot_r*CHUNK_SCALAR_BEATS+:CHUNK_SCALAR_BEATS] <= '0;
        slot_busy_r[done_slot_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_done) done_slot_r <= rel_slot;
  end

  // the next index is kept ready, so an issue only selects it
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rel_index_r <= '0;
      rel_next_r  <= MSM_INDEX_W'(1);
    end else if (issue) begin
      rel_index_r <= rel_next_r;
      rel_next_r  <= rel_next_r + 1'b1;
    end
  end

  // coordinate and scalar RAMs, read one cycle after issue
  logic [FIELD_W-1:0] x_rdata;
  logic [FIELD_W-1:0] y_rdata;
  logic [AXI_DATA_W-1:0] scalar_rdata;

  bnt_ram_1r1w #(
      .WIDTH(FIELD_W),
      .DEPTH(ITEMS)
  ) u_x_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (x_we),
      .i_waddr(beat_item),
      .i_wdata(i_beat.data[FIELD_W-1:0]),
      .i_re   (issue),
      .i_raddr(rel_item),
      .o_rdata(x_rdata)
  );

  bnt_ram_1r1w #(
      .WIDTH(FIELD_W),
      .DEPTH(ITEMS)
  ) u_y_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (y_we),
      .i_waddr(beat_item),
      .i_wdata(i_beat.data[FIELD_W-1:0]),
      .i_re   (issue),
      .i_raddr(rel_item),
      .o_rdata(y_rdata)
  );

  bnt_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(SCALAR_ENTRIES)
  ) u_scalar_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (scalar_we),
      .i_waddr(beat_entry),
      .i_wdata(i_beat.data),
      .i_re   (issue),
      .i_raddr(rel_item[ITEM_W-1:1]),
      .o_rdata(scalar_rdata)
  );

  // read stage, where the item's flags decide
  logic s1_valid_r;
  logic [MSM_INDEX_W-1:0] s1_index_r;
  logic [ITEM_W-1:0] s1_item;
  logic s1_point_bad;
  logic s1_scalar_bad;
  logic s1_error;
  logic s1_drop;
  logic push;
  logic pop;
  logic out_empty;
  logic out_full;
  item_t push_item;
  item_t out_item;
  logic bad_valid_r;
  logic [MSM_INDEX_W-1:0] bad_index_r;
  logic bad_point_r;
  logic bad_scalar_r;

  assign s1_item = s1_index_r[ITEM_W-1:0];
  assign s1_point_bad = x_bad_r[s1_item] || y_bad_r[s1_item] ||
      (inf_r[s1_item] && y_nonzero_r[s1_item]);
  assign s1_scalar_bad = scalar_bad_r[s1_item];
  assign s1_error = x_error_r[s1_item] || y_error_r[s1_item] || scalar_error_r[s1_item[ITEM_W-1:1]];
  assign s1_drop = aborting_r || stopped_r;
  assign push = s1_valid_r && !s1_drop && !s1_error && !s1_point_bad && !s1_scalar_bad;

  assign push_item = '{
          index: s1_index_r,
          infinity: inf_r[s1_item],
          x: x_rdata,
          y: y_rdata,
          scalar: s1_item[0] ? scalar_rdata[AXI_DATA_W-1:SCALAR_W] : scalar_rdata[SCALAR_W-1:0]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      stopped_r   <= 1'b0;
      bad_valid_r <= 1'b0;
    end else if (i_start) begin
      s1_valid_r  <= 1'b0;
      stopped_r   <= 1'b0;
      bad_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      if (s1_valid_r && !s1_drop && (s1_error || s1_point_bad || s1_scalar_bad)) begin
        stopped_r <= 1'b1;
      end
      if (s1_valid_r && !s1_drop && !s1_error && (s1_point_bad || s1_scalar_bad)) begin
        bad_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) s1_index_r <= rel_index_r;
    if (s1_valid_r && !s1_drop && !s1_error && (s1_point_bad || s1_scalar_bad)) begin
      bad_index_r  <= s1_index_r;
      bad_point_r  <= s1_point_bad;
      bad_scalar_r <= s1_scalar_bad;
    end
  end

  // output queue, whose items are still offered after an abort so that an offered item is
  // never withdrawn
  bnt_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_item),
      .i_pop  (pop),
      .o_data (out_item),
      .o_empty(out_empty),
      .o_full (out_full)
  );

  assign pop = !out_empty && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) occupancy_r <= '0;
    else begin
      occupancy_r <= occupancy_r + OCCUPANCY_W'(issue) - OCCUPANCY_W'(pop) -
          OCCUPANCY_W'(s1_valid_r && !push);
    end
  end

  // pass control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r <= 1'b0;
      aborting_r    <= 1'b0;
    end else if (i_start) begin
      pass_active_r <= 1'b1;
      aborting_r    <= 1'b0;
    end else if (i_abort) begin
      pass_active_r <= 1'b0;
      aborting_r    <= 1'b1;
    end
  end

  assign o_valid = !out_empty;
  assign o_index = out_item.index;
  assign o_x = out_item.x;
  assign o_y = out_item.y;
  assign o_inf = out_item.infinity;
  assign o_scalar = out_item.scalar;
  // a finished pass shows its outcome until the next start, and not in the start cycle itself
  assign o_bad_valid = bad_valid_r && !i_start;
  assign o_bad_index = bad_index_r;
  assign o_bad_point = bad_point_r;
  assign o_bad_scalar = bad_scalar_r;
  assign o_done = pass_active_r && !stopped_r && !rel_more_r && !s1_valid_r && out_empty &&
      !i_start;
  assign o_idle = outstanding_r == '0 && !req_valid_r && !check_valid_r && !s1_valid_r &&
      out_empty && !slot_done_r && (aborting_r || !rel_more_r);

`ifndef SYNTHESIS
  // beats each slot expects, for the placement checks
  logic [CHUNK_SLOTS-1:0][REQ_BEATS_W-1:0] slot_scalar_beats_r;
  logic [CHUNK_SLOTS-1:0][REQ_BEATS_W-1:0] slot_point_beats_r;
  logic [MSM_INDEX_W-1:0] expect_index_r;

  always_ff @(posedge i_clk) begin
    if (req_hs && req_r.kind == CHUNK_SCALARS) slot_scalar_beats_r[req_r.slot] <= req_r.beats;
    if (req_hs && req_r.kind == CHUNK_POINTS_KIND) slot_point_beats_r[req_r.slot] <= req_r.beats;
    if (i_start) expect_index_r <= '0;
    else if (o_valid && i_ready) expect_index_r <= expect_index_r + 1'b1;
  end

  a_beat_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> REQ_BEATS_W'(i_beat.beat) < (i_beat.kind == CHUNK_SCALARS ?
      slot_scalar_beats_r[i_beat.slot] : slot_point_beats_r[i_beat.slot]));

  a_beat_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid && !aborting_r |-> slot_busy_r[i_beat.slot]);

  a_beat_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (check_x |-> !x_arrived_r[check_item]) and (check_y |-> !y_arrived_r[check_item]) and
      (check_scalars |-> !scalar_arrived_r[check_entry]));

  a_beat_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> outstanding_r != '0);

  a_ready_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_ready_r && rel_more_r && !i_start |-> item_arrived);

  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && i_ready |-> o_index == expect_index_r);

  a_release_before_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && bad_valid_r |-> o_index < bad_index_r);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready && !i_abort |=> o_valid && $stable(
      out_item
  ));

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !out_full || pop);

  a_chunk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chunk_valid && !i_chunk_ready |=> o_chunk_valid && $stable(
      o_chunk
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> o_idle && i_n != '0 && i_n <= MSM_N_W'(1 << MSM_LOG_N_MAX));
`endif

endmodule
