// Margined target of the sequencer
//
// The goal is the target, or the target moved up or down by 5 % for
// margining. Five percent is round(target / 20), taken as
// floor((target + 10) * 1639 / 2^15), which is exact for every target below
// 2730 mV, and the goal saturates at the top of the reference range.
module tk_seq_goal
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ref_mv_t cfg_seq_target_mv,
    input margin_e cfg_seq_margin,

    output ref_mv_t goal_seq_goal
);

  localparam int unsigned MARGIN_MUL = 1639;
  localparam int unsigned MARGIN_SHIFT = 15;
  localparam int unsigned MARGIN_PROD_W = 22;

  logic [MARGIN_PROD_W-1:0] margin_prod;
  logic [6:0] margin_mv;
  logic [REF_W:0] goal_up;
  ref_mv_t goal_comb;

  assign margin_prod = (MARGIN_PROD_W'(cfg_seq_target_mv) + MARGIN_PROD_W'(10)) *
      MARGIN_PROD_W'(MARGIN_MUL);
  assign margin_mv = 7'(margin_prod >> MARGIN_SHIFT);
  assign goal_up = (REF_W + 1)'(cfg_seq_target_mv) + (REF_W + 1)'(margin_mv);

  always_comb begin
    case (cfg_seq_margin)
      MARGIN_UP: goal_comb = goal_up[REF_W] ? '1 : goal_up[REF_W-1:0];
      MARGIN_DOWN: goal_comb = cfg_seq_target_mv - REF_W'(margin_mv);
      default: goal_comb = cfg_seq_target_mv;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      goal_seq_goal <= '0;
    end else begin
      goal_seq_goal <= goal_comb;
    end
  end

endmodule
