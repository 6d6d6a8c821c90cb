// Bound checker for the drive pads of the cross-strap ownership state machine
module tk_redund_checker (
    input logic clk,
    input logic rst_n,
    input logic ctrl_id,
    input logic drive_claim,
    input logic drive_oe,
    input logic [3:0] state,
    input logic [8:0] step,
    input logic [8:0] drop_limit
);

  // States of tk_redund_own
  localparam logic [3:0] OWN_PULSE = 4'd3;
  localparam logic [3:0] OWN_CONFIRM = 4'd6;
  localparam logic [3:0] OWN_STOP = 4'd13;
  localparam int unsigned PULSE_ID0 = 20;
  localparam int unsigned PULSE_ID1 = 4;
  localparam int unsigned CONFIRM_MAX = 8;
  localparam int unsigned LIMIT_MAX = 257;

  default clocking cb @(posedge clk);
  endclocking

  a_reset_pads :
  assert property (!rst_n |-> !drive_claim && !drive_oe)
  else $error("tk_redund_own: pads driven in reset");

  default disable iff (!rst_n); a_oe_needs_claim :
  assert property (drive_oe |-> drive_claim)
  else $error("tk_redund_own: drive_oe without drive_claim");

  // The arbitration pulse has the length of this controller's ID and is
  // followed by a released line
  a_pulse_id0 :
  assert property ($rose(
      drive_claim
  ) && state == OWN_PULSE && !ctrl_id |-> drive_claim [* PULSE_ID0] ##1 !drive_claim)
  else $error("tk_redund_own: claim pulse of ID 0 not %0d cycles", PULSE_ID0);

  a_pulse_id1 :
  assert property ($rose(
      drive_claim
  ) && state == OWN_PULSE && ctrl_id |-> drive_claim [* PULSE_ID1] ##1 !drive_claim)
  else $error("tk_redund_own: claim pulse of ID 1 not %0d cycles", PULSE_ID1);

  // The confirm step ends within its limit, with drive_oe or released
  a_confirm_limit :
  assert property ($rose(state == OWN_CONFIRM) |-> ##[1:CONFIRM_MAX] state != OWN_CONFIRM)
  else $error("tk_redund_own: confirm longer than %0d cycles", CONFIRM_MAX);

  // The planned drop or the cancel is decided by cycle L after the release
  // instant, the L-th cycle in STOP, and L never exceeds 257
  a_stop_limit :
  assert property (state == OWN_STOP && step == drop_limit - 1'b1 |=> state != OWN_STOP)
  else $error("tk_redund_own: STOP past the drop limit of %0d cycles", drop_limit);

  a_stop_max :
  assert property ($rose(state == OWN_STOP) |-> ##[1:LIMIT_MAX] state != OWN_STOP)
  else $error("tk_redund_own: STOP longer than %0d cycles", LIMIT_MAX);

  a_limit_range :
  assert property (drop_limit >= 9'd19 && drop_limit <= 9'(LIMIT_MAX))
  else $error("tk_redund_own: drop limit %0d out of range", drop_limit);

  c_pulse :
  cover property ($rose(drive_claim) && state == OWN_PULSE);

endmodule
