package bnt_dma_pkg;

  import bnt_pkg::*;

  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BURST_BEATS_W = 5;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam int unsigned ELEM_SHIFT = $clog2(SLOT_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES);
  localparam int unsigned PAGE_BEAT_W = PAGE_SHIFT - BEAT_SHIFT;

  // tile rows are one burst each
  localparam int unsigned TILE_BEATS = (SLOT_BYTES << TILE_LOG_W) / AXI_BEAT_BYTES;
  localparam int unsigned TILE_BEAT_SHIFT = $clog2(TILE_BEATS);

  // A request spans less than 2^(INDEX_W + ELEM_SHIFT) bytes, so the low address half carries
  // into the high half at most once per request. Burst and error addresses take the high half
  // from a precomputed increment instead of a full-width adder.
  localparam int unsigned ADDR_LO_W = 32;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - ADDR_LO_W;
  localparam int unsigned PAGE_LO_W = ADDR_LO_W - PAGE_SHIFT;

  // pitches of a page and more step the page number only
  localparam int unsigned PAGE_PITCH_LOG = PAGE_SHIFT - ELEM_SHIFT;

  // Position of the next burst, with a carry bit above the low page bits. The page after the
  // next page step is kept ready, so the page adder runs from registers only and its result
  // is merely selected when a burst is issued.
  typedef struct packed {
    logic [ADDR_HI_W-1:0]   hi;
    logic [ADDR_HI_W-1:0]   hi_next;
    logic [PAGE_LO_W:0]     page;
    logic [PAGE_LO_W:0]     page_next;
    logic [PAGE_LO_W:0]     page_step;
    logic [PAGE_BEAT_W-1:0] beat;
  } burst_pos_t;

  // pitches of a page or more step the page on every row, smaller ones on a page wrap only
  function automatic logic [PAGE_LO_W:0] page_step(input logic tile,
                                                   input logic [LOG_N_W-1:0] log_pitch);
    if (tile && log_pitch >= LOG_N_W'(PAGE_PITCH_LOG)) begin
      return (PAGE_LO_W + 1)'(1) << (log_pitch - LOG_N_W'(PAGE_PITCH_LOG));
    end
    return (PAGE_LO_W + 1)'(1);
  endfunction

  function automatic burst_pos_t pos_start(input logic [AXI_ADDR_W-1:BEAT_SHIFT] addr,
                                           input logic tile, input logic [LOG_N_W-1:0] log_pitch);
    burst_pos_t pos;
    pos.hi        = addr[AXI_ADDR_W-1:ADDR_LO_W];
    pos.hi_next   = addr[AXI_ADDR_W-1:ADDR_LO_W] + 1'b1;
    pos.page      = {1'b0, addr[ADDR_LO_W-1:PAGE_SHIFT]};
    pos.page_step = page_step(tile, log_pitch);
    pos.page_next = pos.page + pos.page_step;
    pos.beat      = addr[PAGE_SHIFT-1:BEAT_SHIFT];
    return pos;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AXI_ADDR_W-1:0] pos_addr(input burst_pos_t pos);
    return {
      pos.page[PAGE_LO_W] ? pos.hi_next : pos.hi, pos.page[PAGE_LO_W-1:0], pos.beat, BEAT_SHIFT'(0)
    };
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // position after a linear burst of len beats or after a tile row
  function automatic burst_pos_t pos_advance(input burst_pos_t pos, input logic tile,
                                             input logic [LOG_N_W-1:0] log_pitch,
                                             input logic [BURST_BEATS_W-1:0] len);
    burst_pos_t next;
    logic [PAGE_BEAT_W:0] beat;
    logic step;
    next = pos;
    if (tile && log_pitch >= LOG_N_W'(PAGE_PITCH_LOG)) begin
      step = 1'b1;
    end else begin
      if (tile) begin
        beat = {1'b0, pos.beat} +
            ((PAGE_BEAT_W + 1)'(1) << (log_pitch - LOG_N_W'(BEAT_SHIFT - ELEM_SHIFT)));
      end else begin
        beat = {1'b0, pos.beat} + (PAGE_BEAT_W + 1)'(len);
      end
      next.beat = beat[PAGE_BEAT_W-1:0];
      step = beat[PAGE_BEAT_W];
    end
    if (step) begin
      next.page      = pos.page_next;
      next.page_next = pos.page_next + pos.page_step;
    end
    return next;
  endfunction

  // beats of the next linear burst: at most 16, the rest of the vector, up to the 4 KiB boundary
  function automatic logic [BURST_BEATS_W-1:0] burst_beats(input logic [PAGE_BEAT_W-1:0] page_beat,
                                                           input logic [INDEX_W:0] remaining);
    logic [PAGE_BEAT_W:0] to_page;
    logic [INDEX_W:0] beats;
    to_page = (PAGE_BEAT_W + 1)'(PAGE_BYTES / AXI_BEAT_BYTES) - (PAGE_BEAT_W + 1)'(page_beat);
    beats   = remaining;
    if (beats > (INDEX_W + 1)'(MAX_BURST_BEATS)) beats = (INDEX_W + 1)'(MAX_BURST_BEATS);
    if (beats > (INDEX_W + 1)'(to_page)) beats = (INDEX_W + 1)'(to_page);
    return BURST_BEATS_W'(beats);
  endfunction

  // beats of a vector of 2^log_n elements, two elements a beat. A tile has log_n =
  // log_rows + 3 - tile_shrink and 2^(2 - tile_shrink) beats a row, which is the same count.
  function automatic logic [INDEX_W:0] vector_beats(input logic [LOG_N_W-1:0] log_n);
    return (log_n == '0) ? (INDEX_W + 1)'(1'b1) : (INDEX_W + 1)'(1'b1) << (log_n - 1'b1);
  endfunction

  // tile rows of 2^(3 - tile_shrink) elements, one burst each
  function automatic logic [TILE_LOG_W-1:0] row_mask(input logic [1:0] tile_shrink);
    return TILE_LOG_W'({TILE_LOG_W{1'b1}} >> tile_shrink);
  endfunction

  function automatic logic [BURST_BEATS_W-1:0] row_beats(input logic [1:0] tile_shrink);
    return BURST_BEATS_W'(TILE_BEATS) >> tile_shrink;
  endfunction

  // log of the row pitch over the row length, the shift from a row's first element to its offset
  function automatic logic [LOG_N_W-1:0] row_shift(input logic [LOG_N_W-1:0] log_pitch,
                                                   input logic [1:0] tile_shrink);
    return log_pitch - LOG_N_W'(TILE_LOG_W) + LOG_N_W'(tile_shrink);
  endfunction

  // Element k of a request is its k-th element in bus order. A tile sends row k >> (3 - shrink)
  // and column k & row_mask(shrink).

  // element offset from the request address
  function automatic logic [INDEX_W-1:0] elem_offset(
      input logic tile, input logic [LOG_N_W-1:0] shift, input logic [1:0] tile_shrink,
      input logic [INDEX_W-1:0] elem);
    logic [INDEX_W-1:0] column;
    column = INDEX_W'(row_mask(tile_shrink));
    if (!tile) return elem;
    return ((elem & ~column) << shift) | (elem & column);
  endfunction

  // byte offset from the request address of the burst that starts at an element
  function automatic logic [ADDR_LO_W-1:0] burst_offset(
      input logic tile, input logic [LOG_N_W-1:0] shift, input logic [INDEX_W-1:0] elem);
    if (!tile) return ADDR_LO_W'(elem) << ELEM_SHIFT;
    return ADDR_LO_W'(elem) << (shift + LOG_N_W'(ELEM_SHIFT));
  endfunction

  // request address plus a byte offset, high half carry-selected
  function automatic logic [AXI_ADDR_W-1:0] offset_addr(input logic [AXI_ADDR_W-1:0] base,
                                                        input logic [ADDR_HI_W-1:0] base_hi_next,
                                                        input logic [ADDR_LO_W-1:0] offset);
    logic [ADDR_LO_W:0] lo;
    lo = {1'b0, base[ADDR_LO_W-1:0]} + {1'b0, offset};
    return {lo[ADDR_LO_W] ? base_hi_next : base[AXI_ADDR_W-1:ADDR_LO_W], lo[ADDR_LO_W-1:0]};
  endfunction

  // reversal of the low log_rows bits of a group row or column, log_rows from 1 to 3
  function automatic logic [TILE_LOG_W-1:0] group_rev(input logic [TILE_LOG_W-1:0] x,
                                                      input logic [LOG_N_W-1:0] log_rows);
    logic [TILE_LOG_W-1:0] r;
    for (int unsigned i = 0; i < TILE_LOG_W; i++) r[i] = x[TILE_LOG_W-1-i];
    return r >> (LOG_N_W'(TILE_LOG_W) - log_rows);
  endfunction

  // Scratchpad address of a tile element, without spad_base, split into the part of the row
  // and the part of the column: column j of row r sits at {j, r}, or at {rev(r), rev(j)} for a
  // bitrev group.
  function automatic logic [MAX_LOG_N_LIMIT-1:0] row_spad_addr(
      input logic [MAX_LOG_N_LIMIT-1:0] row, input logic [LOG_N_W-1:0] log_rows,
      input logic reversed);
    if (reversed) return MAX_LOG_N_LIMIT'(group_rev(row[TILE_LOG_W-1:0], log_rows)) << log_rows;
    return row;
  endfunction

  function automatic logic [MAX_LOG_N_LIMIT-1:0] column_spad_addr(
      input logic [TILE_LOG_W-1:0] column, input logic [LOG_N_W-1:0] log_rows,
      input logic reversed);
    if (reversed) return MAX_LOG_N_LIMIT'(group_rev(column, log_rows));
    return MAX_LOG_N_LIMIT'(column) << log_rows;
  endfunction

  // bit reversal of the low log_n bits of an index
  function automatic logic [MAX_LOG_N_LIMIT-1:0] bitrev(input logic [MAX_LOG_N_LIMIT-1:0] x,
                                                        input logic [LOG_N_W-1:0] log_n);
    logic [MAX_LOG_N_LIMIT-1:0] r;
    r = '0;
    for (int unsigned i = 0; i < MAX_LOG_N_LIMIT; i++) begin
      r[i] = x[MAX_LOG_N_LIMIT-1-i];
    end
    return r >> (LOG_N_W'(MAX_LOG_N_LIMIT) - log_n);
  endfunction

  // the request address is aligned to a tile row
  function automatic logic row_aligned(input logic [BEAT_SHIFT+TILE_BEAT_SHIFT-1:0] addr,
                                       input logic [1:0] tile_shrink);
    return (BEAT_SHIFT + TILE_BEAT_SHIFT)'(addr << tile_shrink) == '0;
  endfunction

  // spad_base is aligned to the request, which ends inside a buffer of 2^log_onchip elements
  function automatic logic spad_fits(input logic [SPAD_BASE_W-1:0] spad_base,
                                     input logic [LOG_N_W-1:0] log_n,
                                     input int unsigned log_onchip);
    logic [SPAD_BASE_W:0] top;
    top = {1'b0, spad_base} + ((SPAD_BASE_W + 1)'(1) << log_n);
    return (spad_base & ~(~SPAD_BASE_W'(0) << log_n)) == '0 &&
        top <= ((SPAD_BASE_W + 1)'(1) << log_onchip);
  endfunction

endpackage
