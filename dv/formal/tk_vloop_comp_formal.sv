// Proof harness of the compensator and output clamp against a 64-bit reference
//
// Every input is free in every cycle, the coefficient words and the duty
// limits included. For each register that adds, rounds or saturates, the
// harness computes the same expression in 64 bits from the register values
// and inputs of the cycle, and the register must hold exactly that value one
// cycle later. A sum that wrapped would differ from the wide value.
module tk_vloop_comp_formal
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] step,
    input operand_sel_t sel,
    input logic commit,
    input logic avp_product,
    input duty_preload_t preload,
    input ref_ff_t ff,
    input logic moving,
    input logic limited,
    input logic xs_load,
    input logic xs_track,
    input xs_mark_t mark,
    input logic set_mark_valid,
    input vloop_xs_state_t xs_state,
    input coef_t coef_data,
    input verr_t err,
    input logic [16:0] avp_gain,
    input itot_t itotal,
    input duty_t duty_min,
    input duty_t duty_max,
    input logic emit
);

  typedef logic signed [63:0] big_t;

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end
  end

  localparam big_t ACC_HI = big_t'(ACC_MAX);
  localparam big_t ACC_LO = big_t'(ACC_MIN);
  localparam big_t OPERAND_HI = big_t'(OPERAND_MAX);
  localparam big_t OPERAND_LO = big_t'(OPERAND_MIN);

  // Round half up, then saturate
  function automatic big_t wide_round(input big_t value, input logic [3:0] shift);
    big_t half;
    half = (shift == '0) ? big_t'(0) : (big_t'(1) <<< (shift - 1));
    return (value + half) >>> shift;
  endfunction

  function automatic big_t wide_sat(input big_t value, input big_t low, input big_t high);
    if (value > high) begin
      return high;
    end
    if (value < low) begin
      return low;
    end
    return value;
  endfunction

  function automatic big_t acc_sat(input big_t value);
    return wide_sat(value, ACC_LO, ACC_HI);
  endfunction

  function automatic logic acc_out(input big_t value);
    return (value > ACC_HI) || (value < ACC_LO);
  endfunction

  // Device under proof
  acc_t sum_s5;
  acc_t x0;
  acc_t x1;
  acc_t x2;
  prod_t avp_product_q;
  logic saturated;
  duty_preload_t duty_s6;
  logic clamp_hi;
  logic clamp_lo;

  tk_vloop_comp u_comp (
      .gclk(clk),
      .rst_n(rst_n),
      .sched_comp_step(step),
      .sched_comp_sel_q(sel),
      .sched_comp_commit(commit),
      .sched_comp_avp_product(avp_product),
      .sched_comp_preload_q(preload),
      .sched_comp_ff_q(ff),
      .sched_comp_moving(moving),
      .sched_comp_limited(limited),
      .sched_comp_xs_load_q(xs_load),
      .sched_comp_xs_track_q(xs_track),
      .sched_comp_mark_q(mark),
      .sched_comp_set_mark_valid(set_mark_valid),
      .xs_comp_state(xs_state),
      .cfg_vloop_coef_data(coef_data),
      .avp_comp_err_s3(err),
      .clamp_comp_hi_q(clamp_hi),
      .clamp_comp_lo_q(clamp_lo),
      .cfg_duty_min(duty_min),
      .cfg_duty_max(duty_max),
      .cfg_avp_gain(avp_gain),
      .bal_all_itotal(itotal),
      .comp_clamp_sum_s5(sum_s5),
      .comp_xs_x0(x0),
      .comp_xs_x1(x1),
      .comp_xs_x2(x2),
      .comp_avp_product_q(avp_product_q),
      .comp_saturated(saturated)
  );

  tk_vloop_clamp u_clamp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_duty_min(duty_min),
      .cfg_duty_max(duty_max),
      .sched_clamp_emit(emit),
      .sched_clamp_preload_q(preload),
      .comp_clamp_sum_s5(sum_s5),
      .vloop_dpwm_duty_s6(duty_s6),
      .clamp_comp_hi_q(clamp_hi),
      .clamp_comp_lo_q(clamp_lo)
  );

  // Registers of the compensator, widened
  big_t coef_a;
  big_t coef_b;
  shift_word_t shift;
  big_t product_a;
  big_t product_b;
  big_t x0_now;
  big_t x1_now;
  big_t x2_now;
  big_t x0_next_now;
  big_t x1_next_now;
  big_t state_sum_now;
  big_t operand1_now;
  big_t operand2_now;
  big_t ff_sum_now;
  big_t ff_room_now;
  big_t ff_limit_now;
  big_t set_mark_now;
  big_t frame_mark_now;
  big_t sum_s5_now;

  assign coef_a = big_t'(u_comp.coef_a_q);
  assign coef_b = big_t'(u_comp.coef_b_q);
  assign shift = u_comp.shift_q;
  assign product_a = big_t'(u_comp.product_a_q);
  assign product_b = big_t'(u_comp.product_b_q);
  assign x0_now = big_t'(x0);
  assign x1_now = big_t'(x1);
  assign x2_now = big_t'(x2);
  assign x0_next_now = big_t'(u_comp.x0_next_q);
  assign x1_next_now = big_t'(u_comp.x1_next_q);
  assign state_sum_now = big_t'(u_comp.state_sum_q);
  assign operand1_now = big_t'(u_comp.operand1_q);
  assign operand2_now = big_t'(u_comp.operand2_q);
  assign ff_sum_now = big_t'(u_comp.ff_sum_q);
  assign ff_room_now = big_t'(u_comp.ff_room_q);
  assign ff_limit_now = big_t'(u_comp.ff_limit_q);
  assign set_mark_now = big_t'(u_comp.set_mark_q);
  assign frame_mark_now = big_t'(u_comp.frame_mark_q);
  assign sum_s5_now = big_t'(sum_s5);

  // Reference of the cycle
  big_t error_value;
  big_t operand_a_ref;
  big_t operand_b_ref;
  big_t factor_b_ref;
  big_t path_ref;
  big_t path_exact;
  big_t increment_ref;
  big_t integ_exact;
  logic integ_blocked_ref;
  big_t x0_next_ref;
  big_t pole_ref;
  big_t drive_ref;
  big_t branch_exact;
  big_t branch_ref;
  big_t partial_exact;
  big_t total_exact;
  big_t ff_exact;
  big_t ff_ref;
  big_t hi_bound;
  big_t lo_bound;
  big_t ff_room_ref;
  big_t ff_limit_ref;
  logic ff_limited_ref;
  big_t x0_commit_ref;
  big_t load_exact;
  big_t x0_load_ref;
  big_t rounded_duty;
  big_t candidate;
  big_t duty_ref;
  logic over_ref;
  logic under_ref;

  always_comb begin
    error_value = big_t'(err);

    if (sel.operand1) begin
      operand_a_ref = operand1_now;
    end else if (sel.operand2) begin
      operand_a_ref = operand2_now;
    end else begin
      operand_a_ref = error_value;
    end

    if (avp_product) begin
      factor_b_ref  = big_t'({1'b0, avp_gain});
      operand_b_ref = big_t'(itotal);
    end else begin
      factor_b_ref  = coef_b;
      operand_b_ref = (sel.cascade && shift.cascade) ? operand1_now : error_value;
    end

    // Sample path
    path_ref = acc_sat(wide_round(product_a, shift.d));
    path_exact = path_ref + state_sum_now;

    // Integrator
    increment_ref = acc_sat(wide_round(product_a, shift.ki));
    integ_exact = x0_now + increment_ref;
    integ_blocked_ref = moving || ((clamp_hi || limited) && increment_ref > 0) ||
        (clamp_lo && increment_ref < 0);
    x0_next_ref = integ_blocked_ref ? x0_now : acc_sat(integ_exact);

    // Branches
    pole_ref = acc_sat(wide_round(product_a, 4'(VLOOP_POLE_SHIFT)));
    drive_ref = acc_sat(wide_round(product_b, (step == 4'd8) ? shift.r1 : shift.r2));
    branch_exact = pole_ref + drive_ref;
    branch_ref = acc_sat(branch_exact);

    // State sum
    partial_exact = x0_now + x1_now;
    total_exact = acc_sat(partial_exact) + x2_now;

    // Feed-forward and commit
    ff_exact = ff_sum_now + big_t'(ff.step);
    if (preload.valid || xs_load || commit) begin
      ff_ref = ff.valid ? big_t'(ff.step) : big_t'(0);
    end else if (ff.valid) begin
      ff_ref = acc_sat(ff_exact);
    end else begin
      ff_ref = ff_sum_now;
    end

    // Room and stop of the fold, registered on every clock
    hi_bound = big_t'({1'b0, duty_max}) <<< VLOOP_STATE_FRAC_W;
    lo_bound = big_t'({1'b0, duty_min}) <<< VLOOP_STATE_FRAC_W;
    if (clamp_hi && x0_next_now > hi_bound) begin
      ff_room_ref  = 0;
      ff_limit_ref = x0_next_now;
    end else if (clamp_hi) begin
      ff_room_ref  = acc_sat(hi_bound - x0_next_now);
      ff_limit_ref = hi_bound;
    end else if (clamp_lo && x0_next_now < lo_bound) begin
      ff_room_ref  = 0;
      ff_limit_ref = x0_next_now;
    end else begin
      ff_room_ref  = acc_sat(lo_bound - x0_next_now);
      ff_limit_ref = lo_bound;
    end

    ff_limited_ref = (clamp_hi && ff_sum_now > ff_room_now) || (clamp_lo && ff_sum_now < ff_room_now);
    x0_commit_ref = ff_limited_ref ? ff_limit_now : acc_sat(x0_next_now + ff_sum_now);

    // Mirror load
    load_exact = big_t'(xs_state.x0) + x0_now - set_mark_now;
    x0_load_ref = set_mark_valid ? acc_sat(load_exact) : big_t'(xs_state.x0);

    // Clamp to the duty word
    rounded_duty = wide_round(sum_s5_now, 4'(VLOOP_STATE_FRAC_W));
    candidate = preload.valid ? big_t'({1'b0, preload.duty}) : rounded_duty;
    over_ref = candidate > big_t'({1'b0, duty_max});
    under_ref = !over_ref && candidate < big_t'({1'b0, duty_min});
    if (over_ref) begin
      duty_ref = big_t'({1'b0, duty_max});
    end else if (under_ref) begin
      duty_ref = big_t'({1'b0, duty_min});
    end else begin
      duty_ref = candidate;
    end
  end

  // Expected register values, one cycle on
  big_t product_a_exp;
  big_t product_b_exp;
  big_t sum_s5_exp;
  big_t x0_next_exp;
  big_t x1_next_exp;
  big_t state_sum_exp;
  logic state_sum_clip_exp;
  big_t operand1_exp;
  big_t operand2_exp;
  big_t ff_sum_exp;
  big_t ff_room_exp;
  big_t ff_limit_exp;
  big_t frame_mark_exp;
  big_t x0_exp;
  big_t x1_exp;
  big_t x2_exp;
  big_t duty_exp;
  logic hi_exp;
  logic lo_exp;
  logic path_clip_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_a_exp <= '0;
      product_b_exp <= '0;
      sum_s5_exp <= '0;
      x0_next_exp <= '0;
      x1_next_exp <= '0;
      state_sum_exp <= '0;
      state_sum_clip_exp <= 1'b0;
      operand1_exp <= '0;
      operand2_exp <= '0;
      ff_sum_exp <= '0;
      ff_room_exp <= '0;
      ff_limit_exp <= '0;
      frame_mark_exp <= '0;
      x0_exp <= '0;
      x1_exp <= '0;
      x2_exp <= '0;
      duty_exp <= '0;
      hi_exp <= 1'b0;
      lo_exp <= 1'b0;
      path_clip_exp <= 1'b0;
    end else begin
      if (step == 4'd3 || step == 4'd5 || step == 4'd6 || step == 4'd8) begin
        product_a_exp <= coef_a * operand_a_ref;
      end else begin
        product_a_exp <= product_a;
      end
      if (step == 4'd7 || step == 4'd9 || avp_product) begin
        product_b_exp <= factor_b_ref * operand_b_ref;
      end else begin
        product_b_exp <= product_b;
      end

      if (step == 4'd4) begin
        sum_s5_exp <= acc_sat(path_exact);
      end else begin
        sum_s5_exp <= sum_s5_now;
      end
      path_clip_exp <= acc_out(
          wide_round(product_a, shift.d)
      ) || acc_out(
          path_exact
      ) || u_comp.state_sum_clip_q;

      if (step == 4'd6) begin
        x0_next_exp <= x0_next_ref;
      end else begin
        x0_next_exp <= x0_next_now;
      end
      if (step == 4'd8) begin
        x1_next_exp <= branch_ref;
      end else begin
        x1_next_exp <= x1_next_now;
      end

      state_sum_exp <= acc_sat(total_exact);
      state_sum_clip_exp <= acc_out(partial_exact) || acc_out(total_exact);
      operand1_exp <= wide_sat(wide_round(x1_now, 4'(VLOOP_OPERAND_SHIFT)), OPERAND_LO, OPERAND_HI);
      operand2_exp <= wide_sat(wide_round(x2_now, 4'(VLOOP_OPERAND_SHIFT)), OPERAND_LO, OPERAND_HI);
      ff_sum_exp <= ff_ref;
      ff_room_exp  <= ff_room_ref;
      ff_limit_exp <= ff_limit_ref;

      if (xs_load && !preload.valid) begin
        frame_mark_exp <= x0_load_ref;
      end else if (mark.frame && !preload.valid) begin
        frame_mark_exp <= x0_now;
      end else begin
        frame_mark_exp <= frame_mark_now;
      end

      if (preload.valid) begin
        x0_exp <= big_t'({preload.duty, 10'd0});
        x1_exp <= '0;
        x2_exp <= '0;
      end else if (xs_load) begin
        x0_exp <= x0_load_ref;
        x1_exp <= xs_track ? x1_now : big_t'(xs_state.x1);
        x2_exp <= xs_track ? x2_now : big_t'(xs_state.x2);
      end else if (commit) begin
        x0_exp <= x0_commit_ref;
        x1_exp <= x1_next_now;
        x2_exp <= branch_ref;
      end else begin
        x0_exp <= x0_now;
        x1_exp <= x1_now;
        x2_exp <= x2_now;
      end

      if (emit || preload.valid) begin
        duty_exp <= duty_ref;
        hi_exp   <= over_ref;
        lo_exp   <= under_ref;
      end else begin
        duty_exp <= big_t'({1'b0, duty_s6.duty});
        hi_exp   <= clamp_hi;
        lo_exp   <= clamp_lo;
      end
    end
  end

  logic path_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_step_q <= 1'b0;
    end else begin
      path_step_q <= step == 4'd4;
    end
  end

  // Every register equals its wide reference
  always_comb begin
    if (rst_n) begin
      a_product_a : assert (product_a == product_a_exp);
      a_product_b : assert (product_b == product_b_exp);
      a_sum_s5 : assert (sum_s5_now == sum_s5_exp);
      a_path_clip : assert (!path_step_q || u_comp.saturated_q == path_clip_exp);
      a_x0_next : assert (x0_next_now == x0_next_exp);
      a_x1_next : assert (x1_next_now == x1_next_exp);
      a_state_sum : assert (state_sum_now == state_sum_exp);
      a_state_sum_clip : assert (u_comp.state_sum_clip_q == state_sum_clip_exp);
      a_operand1 : assert (operand1_now == operand1_exp);
      a_operand2 : assert (operand2_now == operand2_exp);
      a_ff_sum : assert (ff_sum_now == ff_sum_exp);
      a_ff_room : assert (ff_room_now == ff_room_exp);
      a_ff_limit : assert (ff_limit_now == ff_limit_exp);
      a_frame_mark : assert (frame_mark_now == frame_mark_exp);
      a_x0 : assert (x0_now == x0_exp);
      a_x1 : assert (x1_now == x1_exp);
      a_x2 : assert (x2_now == x2_exp);
      a_duty : assert (big_t'({1'b0, duty_s6.duty}) == duty_exp);
      a_clamp_hi : assert (clamp_hi == hi_exp);
      a_clamp_lo : assert (clamp_lo == lo_exp);
    end
  end

  // Both rails reached
  always_comb begin
    c_x0_high : cover (x0 == ACC_MAX);
    c_x0_low : cover (x0 == ACC_MIN);
    c_sum_high : cover (sum_s5 == ACC_MAX && u_comp.saturated_q);
    c_x2_low : cover (x2 == ACC_MIN);
  end

  // An increment held by the current limit alone
  always_comb begin
    c_limit_hold : cover (step == 4'd6 && limited && !moving && !clamp_hi &&
        u_comp.integ_increment > 0);
  end

endmodule
