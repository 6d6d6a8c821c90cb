// Checker of a pair of cross-strap units on one drive line, at most one owner
module tk_redund_pair_checker (
    input logic drive_oe_0,
    input logic drive_oe_1
);

  // Checked on every change, so the two clock domains need no common clock
  always @(drive_oe_0 or drive_oe_1) begin
    a_one_owner :
    assert (!(drive_oe_0 === 1'b1 && drive_oe_1 === 1'b1))
    else $error("tk_redund: both controllers drive");
  end

endmodule
