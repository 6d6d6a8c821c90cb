// Checker for tk_secded_dec, bound to every instance
//
// The decoder is combinational and has no clock, so these are deferred
// immediate assertions that run once the inputs settle. Concurrent assertions
// clocked by a change of the code word would sample the values from before the
// change. The checker re-encodes the decoded data and measures the distance to
// the received code word.
module tk_secded_checker #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = tk_pkg::secded_check_w(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input logic [CODE_W-1:0] code,
    input logic [DATA_W-1:0] data,
    input logic corrected,
    input logic uncorrectable
);

  logic [CODE_W-1:0] recoded;
  int unsigned distance;

  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data(data),
      .code(recoded)
  );

  assign distance = $countones(code ^ recoded);

  always_comb begin
    if (!$isunknown(code)) begin
      // Round trip of a clean word
      a_clean :
      assert final (!(distance == 0) || (!corrected && !uncorrectable))
      else $error("tk_secded_dec: clean word flagged");

      // Single error corrected
      a_single :
      assert final (!corrected || distance == 1)
      else $error("tk_secded_dec: corrected word is %0d bits from its code word", distance);

      a_flags :
      assert final (!(corrected && uncorrectable))
      else $error("tk_secded_dec: corrected and uncorrectable together");

      a_pass :
      assert final (corrected || uncorrectable || distance == 0)
      else $error("tk_secded_dec: unflagged word is not a code word");
    end
  end

endmodule
