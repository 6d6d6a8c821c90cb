// Hsiao SECDED code shared by the encoder and the decoder
package tk_secded_pkg;

  localparam int unsigned CHECK_MAX = 8;

  // Column of the parity-check matrix for data bit index. Columns are the odd
  // weights of three and up in order of weight, then of value, so every column
  // is distinct and a single error always gives an odd syndrome.
  function automatic logic [CHECK_MAX-1:0] hsiao_column(input int unsigned check_w,
                                                        input int unsigned index);
    int unsigned count;
    logic [CHECK_MAX-1:0] column;
    count  = 0;
    column = '0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (count == index) begin
            column = CHECK_MAX'(value);
          end
          count++;
        end
      end
    end
    return column;
  endfunction

  // Largest data width that check_w check bits can protect
  function automatic int unsigned hsiao_capacity(input int unsigned check_w);
    int unsigned count;
    count = 0;
    for (int unsigned value = 0; value < (1 << check_w); value++) begin
      if ($countones(value) >= 3 && $countones(value) % 2 == 1) begin
        count++;
      end
    end
    return count;
  endfunction

endpackage
