// SECDED decoder: corrects one flipped bit and flags two
//
// The syndrome is the received check word against the check word recomputed
// from the received data. A zero syndrome is a clean word, an odd one that
// matches a data column or a single check bit is corrected, and every other
// syndrome (even weight, or an odd column that no data bit uses) is flagged
// uncorrectable and the data is passed on as read.
module tk_secded_dec
  import tk_secded_pkg::*;
#(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = tk_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic corrected,
    output logic uncorrectable
);

  logic [DATA_W-1:0] data_in;
  logic [CHECK_W-1:0] check_in;
  /* verilator lint_off UNUSEDSIGNAL */  // only the check half of the re-encoded word is compared
  logic [CODE_W-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHECK_W-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic data_hit;
  logic check_hit;

  assign data_in  = code[DATA_W-1:0];
  assign check_in = code[CODE_W-1:DATA_W];

  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data(data_in),
      .code(recoded)
  );

  assign syndrome = check_in ^ recoded[CODE_W-1:DATA_W];

  // Syndrome match per data bit
  for (genvar index = 0; index < DATA_W; index++) begin : g_locate
    localparam logic [CHECK_MAX-1:0] COLUMN = hsiao_column(CHECK_W, index);
    assign flip[index] = (syndrome == COLUMN[CHECK_W-1:0]);
  end

  assign data_hit = |flip;
  assign check_hit = ($countones(syndrome) == 1);

  assign data = data_in ^ flip;
  assign corrected = data_hit | check_hit;
  assign uncorrectable = (syndrome != '0) & ~data_hit & ~check_hit;

endmodule
