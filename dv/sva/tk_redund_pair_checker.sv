// Checker of a pair of cross-strap units on one drive line, at most one owner
module tk_redund_pair_checker (
    input logic clk_0,
    input logic clk_1,
    input logic live_0,
    input logic live_1,
    input logic [3:0] role_0,
    input logic [3:0] role_1,
    input logic drive_oe_0,
    input logic drive_oe_1
);

  logic owning_0;
  logic owning_1;

  // OWNER or HANDING_OVER, of a controller whose pins are live
  assign owning_0 = live_0 && (role_0 == 4'd4 || role_0 == 4'd5);
  assign owning_1 = live_1 && (role_1 == 4'd4 || role_1 == 4'd5);

  // Checked on every change, so the two clock domains need no common clock
  always @(drive_oe_0 or drive_oe_1) begin
    a_one_owner :
    assert (!(drive_oe_0 === 1'b1 && drive_oe_1 === 1'b1))
    else $error("tk_redund: both controllers drive");
  end

  // The same rules at every edge of either clock
  a_one_driver_0 :
  assert property (@(posedge clk_0) !(drive_oe_0 && drive_oe_1));

  a_one_driver_1 :
  assert property (@(posedge clk_1) !(drive_oe_0 && drive_oe_1));

  a_one_owning_0 :
  assert property (@(posedge clk_0) !(owning_0 && owning_1));

  a_one_owning_1 :
  assert property (@(posedge clk_1) !(owning_0 && owning_1));

endmodule
