// ============================================================================
// ino_secded_pkg.sv : Hsiao SECDED code size and parity-check columns
// ============================================================================

package ino_secded_pkg;

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam int SECDED_MAX_DATA_W = 256;
  localparam int SECDED_MAX_CHECK_W = 10;

  typedef logic [SECDED_MAX_CHECK_W-1:0] secded_column_t;
  typedef secded_column_t [SECDED_MAX_DATA_W-1:0] secded_matrix_t;

  // ==========================================================================
  // Code size
  // ==========================================================================
  // Odd-weight columns of weight 3 or more number 2^(r-1) - r
  function automatic int secded_check_w(input int data_w);
    for (int r = 2; r <= SECDED_MAX_CHECK_W; r++) begin
      if ((2 ** (r - 1)) - r >= data_w) begin
        return r;
      end
    end
    return SECDED_MAX_CHECK_W;
  endfunction

  function automatic int secded_code_w(input int data_w);
    return data_w + secded_check_w(data_w);
  endfunction

  // ==========================================================================
  // Column helpers
  // ==========================================================================
  function automatic int secded_weight(input int pattern, input int check_w);
    int count;
    count = 0;
    for (int i = 0; i < check_w; i++) begin
      count += (pattern >> i) & 1;
    end
    return count;
  endfunction

  function automatic int secded_rotate(input int pattern, input int check_w);
    int mask;
    mask = (1 << check_w) - 1;
    return ((pattern << 1) | (pattern >> (check_w - 1))) & mask;
  endfunction

  // A pattern leads its rotation orbit when no rotation of it is smaller
  function automatic bit secded_orbit_leader(input int pattern, input int check_w);
    int rotation;
    rotation = pattern;
    for (int i = 1; i < check_w; i++) begin
      rotation = secded_rotate(rotation, check_w);
      if (rotation < pattern) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================
  // Data columns are taken by weight (3, 5, ...) and, within a weight, as
  // whole rotation orbits. A whole orbit adds the same count to every row, so
  // the rows stay balanced up to the one partly used orbit at the end.
  function automatic secded_matrix_t secded_matrix(input int data_w, input int check_w);
    secded_matrix_t matrix;
    int             column;
    int             rotation;
    matrix = '0;
    column = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int pattern = 1; pattern < (1 << check_w); pattern++) begin
        if (column < data_w && secded_weight(
                pattern, check_w
            ) == weight && secded_orbit_leader(
                pattern, check_w
            )) begin
          rotation = pattern;
          do begin
            if (column < data_w) begin
              matrix[column] = secded_column_t'(rotation);
            end
            column++;
            rotation = secded_rotate(rotation, check_w);
          end while (rotation != pattern);
        end
      end
    end
    return matrix;
  endfunction

endpackage
