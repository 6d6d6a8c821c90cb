// SECDED encoder, codeword {check, data}
module tk_secded_enc
  import tk_secded_pkg::*;
#(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = tk_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  logic [CHECK_W-1:0] check;

  if (DATA_W > hsiao_capacity(CHECK_W)) begin : g_width_check
    $error("tk_secded_enc: DATA_W %0d exceeds the code capacity", DATA_W);
  end

  for (genvar bit_idx = 0; bit_idx < CHECK_W; bit_idx++) begin : g_check
    // Data bits whose column has this check bit set
    localparam logic [DATA_W-1:0] MASK = row_mask(3'(bit_idx));
    assign check[bit_idx] = ^(data & MASK);
  end

  function automatic logic [DATA_W-1:0] row_mask(input logic [2:0] row);
    logic [DATA_W-1:0] mask;
    logic [CHECK_MAX-1:0] column;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      column = hsiao_column(CHECK_W, index);
      mask[index] = column[row];
    end
    return mask;
  endfunction

  assign code = {check, data};

endmodule
