// ============================================================================
// ino_ingest_pkg.sv : ingest build constants and event count
// ============================================================================

package ino_ingest_pkg;

  // ==========================================================================
  // Row accumulator layout
  // ==========================================================================
  // A band is split in two halves when each half covers the three-cycle
  // read-to-write distance; shorter bands get one RAM per word.
  localparam int ROW_SPLIT_MIN = 6;

  function automatic int band_words(input int pixels);
    return pixels / 4;
  endfunction

  function automatic int row_rams_per_bank(input int pixels);
    return (band_words(pixels) >= ROW_SPLIT_MIN) ? 2 : band_words(pixels);
  endfunction

  function automatic int row_rams(input int pixels);
    return 2 * row_rams_per_bank(pixels);
  endfunction

  // Select and address widths of a beat's place in a bank
  function automatic int row_sel_w(input int pixels);
    return (row_rams_per_bank(pixels) > 2) ? $clog2(row_rams_per_bank(pixels)) : 1;
  endfunction

  function automatic int row_addr_w(input int pixels);
    int upper;
    upper = band_words(pixels) - band_words(pixels) / 2;
    return (row_rams_per_bank(pixels) == 2 && upper > 2) ? $clog2(upper) : 1;
  endfunction

  function automatic int mask_words(input int pixels);
    return (pixels + 31) / 32;
  endfunction

  // ==========================================================================
  // EDAC event outputs of ino_ingest
  // ==========================================================================
  // Row accumulator RAMs, then band map copies 0 and 1, then mask copies
  localparam int TABLE_EVENTS = 4;

  function automatic int ingest_evt_count(input int pixels);
    return row_rams(pixels) + TABLE_EVENTS;
  endfunction

endpackage
