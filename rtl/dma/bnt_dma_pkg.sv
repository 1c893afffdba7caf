package bnt_dma_pkg;

  import bnt_pkg::*;

  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned BURST_BEATS_W = 5;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam logic [2:0] BEAT_SIZE = 3'd6;
  localparam int unsigned ELEM_SHIFT = $clog2(SLOT_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES);

  // address of an element of a vector. Every burst address and error address is formed here,
  // so a strided tile mode only has to change this function.
  function automatic logic [AXI_ADDR_W-1:0] elem_addr(input logic [AXI_ADDR_W-1:0] base,
                                                      input logic [INDEX_W:0] elem);
    return base + (AXI_ADDR_W'(elem) << ELEM_SHIFT);
  endfunction

  // beats of the next burst: at most 16, the rest of the vector, up to the 4 KiB boundary
  function automatic logic [BURST_BEATS_W-1:0] burst_beats(
      input logic [PAGE_SHIFT-1:BEAT_SHIFT] page_beat, input logic [INDEX_W:0] remaining);
    logic [PAGE_SHIFT-BEAT_SHIFT:0] to_page;
    logic [INDEX_W:0] beats;
    to_page = (PAGE_SHIFT - BEAT_SHIFT + 1)'(PAGE_BYTES / AXI_BEAT_BYTES) -
        (PAGE_SHIFT - BEAT_SHIFT + 1)'(page_beat);
    beats = remaining;
    if (beats > (INDEX_W + 1)'(MAX_BURST_BEATS)) beats = (INDEX_W + 1)'(MAX_BURST_BEATS);
    if (beats > (INDEX_W + 1)'(to_page)) beats = (INDEX_W + 1)'(to_page);
    return BURST_BEATS_W'(beats);
  endfunction

  // beats of a vector of 2^log_n elements, two elements a beat
  function automatic logic [INDEX_W:0] vector_beats(input logic [LOG_N_W-1:0] log_n);
    return (log_n == '0) ? (INDEX_W + 1)'(1'b1) : (INDEX_W + 1)'(1'b1) << (log_n - 1'b1);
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

endpackage
