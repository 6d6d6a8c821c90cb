// Bound checker of the compensator arithmetic against a 64-bit reference
module tk_vloop_comp_checker
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] step,
    input logic commit,
    input logic moving,
    input logic limited,
    input logic preload_valid,
    input logic xs_load,
    input logic clamp_hi,
    input logic clamp_lo,
    input duty_t duty_min,
    input duty_t duty_max,
    input ref_ff_t ff,
    input prod_t product_a,
    input prod_t product_b,
    input shift_word_t shift,
    input acc_t x0,
    input acc_t x1,
    input acc_t x2,
    input acc_t x0_next,
    input acc_t x1_next,
    input acc_t state_sum,
    input acc_t ff_sum,
    input acc_t sum_s5
);

  typedef logic signed [63:0] big_t;

  localparam int unsigned STATE_FRAC = VLOOP_STATE_FRAC_W;

  localparam big_t ACC_HI = big_t'(ACC_MAX);
  localparam big_t ACC_LO = big_t'(ACC_MIN);

  function automatic big_t wide_round(input big_t value, input logic [3:0] shift_by);
    big_t half;
    half = (shift_by == '0) ? big_t'(0) : (big_t'(1) <<< (shift_by - 1));
    return (value + half) >>> shift_by;
  endfunction

  function automatic big_t acc_sat(input big_t value);
    if (value > ACC_HI) begin
      return ACC_HI;
    end
    if (value < ACC_LO) begin
      return ACC_LO;
    end
    return value;
  endfunction

  // Reference of the cycle
  big_t path_ref;
  big_t increment_ref;
  big_t x0_next_ref;
  big_t branch_ref;
  big_t state_sum_ref;
  big_t ff_sum_ref;
  big_t x0_commit_ref;
  big_t ff_fold_ref;
  big_t ff_hi_bound;
  big_t ff_lo_bound;
  duty_t duty_min_q;
  duty_t duty_max_q;

  // The fold takes the duty limits of the cycle before the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_min_q <= '0;
      duty_max_q <= '0;
    end else begin
      duty_min_q <= duty_min;
      duty_max_q <= duty_max;
    end
  end

  always_comb begin
    path_ref = acc_sat(acc_sat(wide_round(big_t'(product_a), shift.d)) + big_t'(state_sum));

    increment_ref = acc_sat(wide_round(big_t'(product_a), shift.ki));
    if (moving || ((clamp_hi || limited) && increment_ref > 0) ||
        (clamp_lo && increment_ref < 0)) begin
      x0_next_ref = big_t'(x0);
    end else begin
      x0_next_ref = acc_sat(big_t'(x0) + increment_ref);
    end

    branch_ref = acc_sat(
      acc_sat(
        wide_round(big_t'(product_a), 4'(VLOOP_POLE_SHIFT))
      ) + acc_sat(
        wide_round(big_t'(product_b), (step == 4'd8) ? shift.r1 : shift.r2))
    );

    state_sum_ref = acc_sat(acc_sat(big_t'(x0) + big_t'(x1)) + big_t'(x2));

    ff_sum_ref = acc_sat(big_t'(ff_sum) + big_t'(ff.step));
    ff_fold_ref = big_t'(x0_next) + big_t'(ff_sum);
    ff_hi_bound = big_t'(duty_max_q) <<< STATE_FRAC;
    ff_lo_bound = big_t'(duty_min_q) <<< STATE_FRAC;
    if (clamp_hi && ff_sum > 0) begin
      x0_commit_ref = (ff_fold_ref < ff_hi_bound) ? ff_fold_ref : ff_hi_bound;
      if (big_t'(x0_next) > x0_commit_ref) x0_commit_ref = big_t'(x0_next);
    end else if (clamp_lo && ff_sum < 0) begin
      x0_commit_ref = (ff_fold_ref > ff_lo_bound) ? ff_fold_ref : ff_lo_bound;
      if (big_t'(x0_next) < x0_commit_ref) x0_commit_ref = big_t'(x0_next);
    end else begin
      x0_commit_ref = acc_sat(ff_fold_ref);
    end
  end

  // Reset since the last tick. The clock is gated off through reset, so no
  // tick falls inside it, and Verilator, unlike the standard, does not let a
  // disable iff between two ticks cut an attempt; this flag cuts it instead.
  logic reset_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_gap <= 1'b1;
    end else begin
      reset_gap <= 1'b0;
    end
  end

  // Every sum equals its saturated wide value
  a_sum_s5_ref :
  assert property (@(posedge clk) disable iff (!rst_n) step == 4'd4 |=> reset_gap || big_t'(sum_s5) == $past(
      path_ref
  ));

  a_x0_next_ref :
  assert property (@(posedge clk) disable iff (!rst_n) step == 4'd6 |=> reset_gap || big_t'(x0_next) == $past(
      x0_next_ref
  ));

  a_x1_next_ref :
  assert property (@(posedge clk) disable iff (!rst_n) step == 4'd8 |=> reset_gap || big_t'(x1_next) == $past(
      branch_ref
  ));

  a_state_sum_ref :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 reset_gap || big_t'(state_sum) == $past(
      state_sum_ref
  ));

  a_ff_sum_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    ff.valid && !(preload_valid || xs_load || commit) |=> reset_gap || big_t'(ff_sum) == $past(
      ff_sum_ref
  ));

  a_commit_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit && !preload_valid && !xs_load |=> reset_gap ||
        big_t'(x0) == $past(
      x0_commit_ref
  ) && big_t'(x2) == $past(
      branch_ref
  ) && x1 == $past(
      x1_next
  ));

endmodule
