// Check-bit count and Hsiao column order for the SECDED codes
package rpf_secded_pkg;

  localparam int unsigned MAX_CHECK_W = 12;
  typedef logic [MAX_CHECK_W-1:0] column_t;

  // CHECK BITS
  // Smallest r with 2^(r-1) >= data_w + r (64 -> 8, 31 -> 7).
  function automatic int unsigned secded_check_bits(int unsigned data_w);
    int unsigned check_w;
    check_w = 2;
    while ((1 << (check_w - 1)) < data_w + check_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  // COLUMN ORDER
  function automatic column_t first_column();
    return column_t'(7);
  endfunction


  // Data columns are the odd-weight values of weight 3 and up, by weight and then by value. The next
  // value of equal weight comes from Gosper's step. Past the top of the code it moves to weight + 2.
  function automatic column_t next_column(column_t column, int unsigned check_w);
    column_t lowest;
    column_t ripple;
    column_t ones;
    int unsigned weight;
    lowest = column & (~column + 1'b1);
    ripple = column + lowest;
    ones   = (ripple ^ column) >> 2;
    while (!lowest[0]) begin
      ones   = ones >> 1;
      lowest = lowest >> 1;
    end
    if (ripple >= column_t'(1 << check_w) || ripple == '0) begin
      weight = $countones(column) + 2;
      return column_t'((1 << weight) - 1);
    end
    return ripple | ones;
  endfunction

endpackage
