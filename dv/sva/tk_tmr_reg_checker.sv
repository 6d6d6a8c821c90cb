// Checker for tk_tmr_reg, bound to every instance
//
// An upset is taken to be a flip of one copy between two clock edges, which
// is what a particle strike does and what the testbenches inject by force and
// release. A fault held on a copy across an edge is outside these properties.
module tk_tmr_reg_checker #(
    parameter int unsigned W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic [W-1:0] d,
    input logic [W-1:0] q,
    input logic err,
    input logic [W-1:0] copy0_q,
    input logic [W-1:0] copy1_q,
    input logic [W-1:0] copy2_q
);

  logic all_equal;
  logic single_upset;
  logic [W-1:0] pair_value;

  assign all_equal = (copy0_q == copy1_q) && (copy1_q == copy2_q);

  // Exactly one copy differs from the other two
  assign single_upset = !all_equal &&
      ((copy0_q == copy1_q) || (copy1_q == copy2_q) || (copy0_q == copy2_q));
  assign pair_value = (copy0_q == copy1_q) ? copy0_q : copy2_q;

  // Low at the first edge after a reset. Some simulators let an attempt that
  // spans an asynchronous reset run on, so the |=> checks accept that edge.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Upset masked
  a_masked :
  assert property (single_upset |-> q == pair_value)
  else $error("tk_tmr_reg: single upset reached q");

  // Disagreement flagged
  a_err_set :
  assert property (!all_equal |-> err)
  else $error("tk_tmr_reg: copies disagree with err low");

  a_err_clear :
  assert property (all_equal |-> !err)
  else $error("tk_tmr_reg: err high with equal copies");

  // Upset repaired at the next edge
  a_repaired :
  assert property (single_upset |=> !live_q || all_equal)
  else $error("tk_tmr_reg: single upset still present one cycle later");

  // Load and hold
  a_load :
  assert property (en |=> !live_q || q == $past(d))
  else $error("tk_tmr_reg: q did not load d");

  a_hold :
  assert property (!en |=> !live_q || q == $past(q))
  else $error("tk_tmr_reg: q moved without en");

endmodule
