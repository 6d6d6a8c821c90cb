// Compensator datapath on two shared 18x18 multipliers
//
// Multiplier A takes d*e[n] on the sample's path and then the integrator
// and pole products, multiplier B the branch input products and the AVP
// product. Coefficients are registered as they arrive from the read port, and
// every product is registered before it is shifted, rounded and added with
// saturation. The three branch states are written together at the commit,
// where x0 also takes the reference feed-forward collected since the last one.
module tk_vloop_comp
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic gclk,
    input logic rst_n,
    input logic [3:0] sched_comp_step,
    input operand_sel_t sched_comp_sel_q,
    input logic sched_comp_commit,
    input logic sched_comp_avp_product,
    input duty_preload_t sched_comp_preload_q,
    input ref_ff_t sched_comp_ff_q,
    input logic sched_comp_moving,
    input logic sched_comp_limited,
    input logic sched_comp_xs_load_q,
    input logic sched_comp_xs_track_q,
    input xs_mark_t sched_comp_mark_q,
    input logic sched_comp_set_mark_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the bank is the configuration's, not loaded here
    input vloop_xs_state_t xs_comp_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input coef_t cfg_vloop_coef_data,
    input verr_t avp_comp_err_s3,
    input logic clamp_comp_hi_q,
    input logic clamp_comp_lo_q,
    input duty_t cfg_duty_min,
    input duty_t cfg_duty_max,
    input logic [16:0] cfg_avp_gain,
    input itot_t bal_all_itotal,
    output acc_t comp_clamp_sum_s5,
    output acc_t comp_xs_x0,
    output acc_t comp_xs_x1,
    output acc_t comp_xs_x2,
    output prod_t comp_avp_product_q,
    output logic comp_saturated
);

  localparam int unsigned STATE_FRAC = VLOOP_STATE_FRAC_W;

  // Coefficient and product registers
  coef_t coef_a_q;
  coef_t coef_b_q;
  shift_word_t shift_q;
  prod_t product_a_q;
  prod_t product_b_q;

  // States and their derived operands
  acc_t x0_q;
  acc_t x1_q;
  acc_t x2_q;
  acc_t x0_next_q;
  acc_t x1_next_q;
  acc_t state_sum_q;
  logic state_sum_clip_q;
  operand_t operand1_q;
  operand_t operand2_q;
  logic operand1_clip_q;
  logic operand2_clip_q;
  acc_t sum_s5_q;
  logic saturated_q;

  logic at_step2;
  logic at_step3;
  logic at_step4;
  logic at_step5;
  logic at_step6;
  logic at_step7;
  logic at_step8;
  logic at_step9;

  assign at_step2 = sched_comp_step == 4'd2;
  assign at_step3 = sched_comp_step == 4'd3;
  assign at_step4 = sched_comp_step == 4'd4;
  assign at_step5 = sched_comp_step == 4'd5;
  assign at_step6 = sched_comp_step == 4'd6;
  assign at_step7 = sched_comp_step == 4'd7;
  assign at_step8 = sched_comp_step == 4'd8;
  assign at_step9 = sched_comp_step == 4'd9;

  // Multiplier operands
  operand_t error_operand;
  operand_t operand_a;
  operand_t operand_b;
  coef_t factor_b;
  prod_t product_a;
  prod_t product_b;

  assign error_operand = operand_t'(avp_comp_err_s3);

  always_comb begin
    if (sched_comp_sel_q.operand1) begin
      operand_a = operand1_q;
    end else if (sched_comp_sel_q.operand2) begin
      operand_a = operand2_q;
    end else begin
      operand_a = error_operand;
    end
  end

  always_comb begin
    if (sched_comp_avp_product) begin
      factor_b  = coef_t'({1'b0, cfg_avp_gain});
      operand_b = operand_t'(bal_all_itotal);
    end else begin
      factor_b  = coef_b_q;
      operand_b = (sched_comp_sel_q.cascade && shift_q.cascade) ? operand1_q : error_operand;
    end
  end

  assign product_a = coef_a_q * operand_a;
  assign product_b = factor_b * operand_b;

  // Saturated terms as the bound checker sees them. The adders below take
  // base and round bit apart instead.
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  acc_t path_term;
  acc_t pole_term;
  acc_t drive_term;
  /* verilator lint_on UNUSEDSIGNAL */

  // Main path, d*e[n] plus the state sum
  rounded_t path_round;
  wide_t    path_sum;

  assign path_round = round_sat(wide_t'(product_a_q), shift_q.d);
  assign path_term = rounded_value(path_round.base, path_round.round);
  assign path_sum = widen_term(path_round.base) + widen(state_sum_q) + widen_bit(path_round.round);

  // Integrator with conditional integration, also against the current limit
  rounded_t integ_round;
  acc_t     integ_increment;
  wide_t    integ_sum;
  logic     integ_blocked;
  acc_t     x0_next;

  assign integ_round = round_sat(wide_t'(product_a_q), shift_q.ki);
  assign integ_increment = rounded_value(integ_round.base, integ_round.round);
  assign integ_sum = widen(x0_q) + widen_term(integ_round.base) + widen_bit(integ_round.round);
  assign integ_blocked = sched_comp_moving
      || ((clamp_comp_hi_q || sched_comp_limited) && (integ_increment > 0))
      || (clamp_comp_lo_q && (integ_increment < 0));
  assign x0_next = integ_blocked ? x0_q : sat_acc(integ_sum);

  // Branches, pole term from A and input term from B
  rounded_t pole_round;
  rounded_t drive_round;
  wide_t    branch_bases;
  wide_t    branch_sum;
  acc_t     branch_next;

  assign pole_round = round_sat(wide_t'(product_a_q), shift_t'(VLOOP_POLE_SHIFT));
  assign pole_term = rounded_value(pole_round.base, pole_round.round);
  assign drive_round = round_sat(wide_t'(product_b_q), at_step8 ? shift_q.r1 : shift_q.r2);
  assign drive_term = rounded_value(drive_round.base, drive_round.round);
  assign branch_bases = widen_term(pole_round.base) + widen_term(drive_round.base);
  assign branch_sum = branch_bases + widen_bit(pole_round.round) + widen_bit(drive_round.round);
  assign branch_next = sat_acc(branch_sum);

  // State sum and operands, refreshed on every enabled clock
  wide_t partial_sum;
  acc_t  partial_term;
  wide_t total_sum;
  acc_t  state_sum_next;
  wide_t operand1_wide;
  wide_t operand2_wide;

  assign partial_sum = widen(x0_q) + widen(x1_q);
  assign partial_term = sat_acc(partial_sum);
  assign total_sum = widen(partial_term) + widen(x2_q);
  assign state_sum_next = sat_acc(total_sum);
  assign operand1_wide = round_shift(widen(x1_q), shift_t'(VLOOP_OPERAND_SHIFT));
  assign operand2_wide = round_shift(widen(x2_q), shift_t'(VLOOP_OPERAND_SHIFT));

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      state_sum_q <= '0;
      state_sum_clip_q <= 1'b0;
      operand1_q <= '0;
      operand2_q <= '0;
      operand1_clip_q <= 1'b0;
      operand2_clip_q <= 1'b0;
    end else begin
      state_sum_q <= state_sum_next;
      state_sum_clip_q <= acc_clips(partial_sum) || acc_clips(total_sum);
      operand1_q <= sat_operand(operand1_wide);
      operand2_q <= sat_operand(operand2_wide);
      operand1_clip_q <= operand_clips(operand1_wide);
      operand2_clip_q <= operand_clips(operand2_wide);
    end
  end

  // Coefficient capture
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      coef_a_q <= '0;
    end else if (at_step2 || at_step4 || at_step5 || at_step7) begin
      coef_a_q <= cfg_vloop_coef_data;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      coef_b_q <= '0;
    end else if (at_step6 || at_step8) begin
      coef_b_q <= cfg_vloop_coef_data;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (at_step3) begin
      shift_q <= cfg_vloop_coef_data[$bits(shift_word_t)-1:0];
    end
  end

  // Products
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      product_a_q <= '0;
    end else if (at_step3 || at_step5 || at_step6 || at_step8) begin
      product_a_q <= product_a;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      product_b_q <= '0;
    end else if (at_step7 || at_step9 || sched_comp_avp_product) begin
      product_b_q <= product_b;
    end
  end

  // Sum on the sample's path, cycle 5
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s5_q <= '0;
    end else if (at_step4) begin
      sum_s5_q <= sat_acc(path_sum);
    end
  end

  // Next states
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      x0_next_q <= '0;
    end else if (at_step6) begin
      x0_next_q <= x0_next;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      x1_next_q <= '0;
    end else if (at_step8) begin
      x1_next_q <= branch_next;
    end
  end

  // Reference feed-forward, collected between commits and added to x0 at the
  // next commit. On the sample's clamp the fold stops at that clamp's duty, so
  // x0 takes the reference's duty without winding up past the rail.
  acc_t  ff_sum_q;
  acc_t  ff_step;
  wide_t ff_sum_next;
  wide_t ff_fold_sum;
  logic  ff_limited;
  acc_t  x0_commit;
  logic  ff_restart;

  // Room to the clamp's duty, registered on every clock so that no compare
  // against the bound follows the fold adder at the commit. At the commit it
  // holds the values of cycle 9.
  acc_t  ff_room_q;
  acc_t  ff_limit_q;
  wide_t ff_hi_room;
  wide_t ff_lo_room;
  acc_t  ff_room;
  acc_t  ff_limit;

  assign ff_hi_room = wide_t'({1'b0, cfg_duty_max, STATE_FRAC'(0)}) - widen(x0_next_q);
  assign ff_lo_room = wide_t'({1'b0, cfg_duty_min, STATE_FRAC'(0)}) - widen(x0_next_q);

  always_comb begin
    if (clamp_comp_hi_q && (ff_hi_room < 0)) begin
      ff_room  = '0;
      ff_limit = x0_next_q;
    end else if (clamp_comp_hi_q) begin
      ff_room  = sat_acc(ff_hi_room);
      ff_limit = acc_t'({1'b0, cfg_duty_max, STATE_FRAC'(0)});
    end else if (clamp_comp_lo_q && (ff_lo_room > 0)) begin
      ff_room  = '0;
      ff_limit = x0_next_q;
    end else begin
      ff_room  = sat_acc(ff_lo_room);
      ff_limit = acc_t'({1'b0, cfg_duty_min, STATE_FRAC'(0)});
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      ff_room_q  <= '0;
      ff_limit_q <= '0;
    end else begin
      ff_room_q  <= ff_room;
      ff_limit_q <= ff_limit;
    end
  end

  assign ff_step = acc_t'(sched_comp_ff_q.step);
  assign ff_sum_next = widen(ff_sum_q) + widen(ff_step);
  assign ff_fold_sum = widen(x0_next_q) + widen(ff_sum_q);
  assign ff_limited = (clamp_comp_hi_q && (ff_sum_q > ff_room_q))
      || (clamp_comp_lo_q && (ff_sum_q < ff_room_q));
  assign x0_commit = ff_limited ? ff_limit_q : sat_acc(ff_fold_sum);
  assign ff_restart = sched_comp_preload_q.valid || sched_comp_xs_load_q || sched_comp_commit;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      ff_sum_q <= '0;
    end else if (ff_restart) begin
      ff_sum_q <= sched_comp_ff_q.valid ? ff_step : '0;
    end else if (sched_comp_ff_q.valid) begin
      ff_sum_q <= sat_acc(ff_sum_next);
    end
  end

  // Saturation seen by the sample
  logic path_clips;
  logic integ_clips;
  logic branch_clips;

  assign path_clips = path_round.clip || acc_clips(path_sum) || state_sum_clip_q;
  assign integ_clips = integ_round.clip || (!integ_blocked && acc_clips(
      integ_sum
  )) || operand1_clip_q;
  assign branch_clips = pole_round.clip || drive_round.clip || acc_clips(branch_sum);

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= 1'b0;
    end else if (at_step4) begin
      saturated_q <= path_clips;
    end else if (at_step6) begin
      saturated_q <= saturated_q || integ_clips;
    end else if (at_step8) begin
      saturated_q <= saturated_q || branch_clips || operand2_clip_q;
    end
  end

  assign comp_saturated = saturated_q || branch_clips || (!ff_limited && acc_clips(ff_fold_sum));

  // x0 marks at the owner's frames. The mark of the frame before part 0 lies
  // within a sample of the owner's snapshot, so the load adds our own x0
  // movement since then to the mirrored x0, which is a set time old.
  acc_t  frame_mark_q;
  acc_t  set_mark_q;
  wide_t load_sum;
  acc_t  x0_load;

  assign load_sum = widen(xs_comp_state.x0) + widen(x0_q) - widen(set_mark_q);
  assign x0_load  = sched_comp_set_mark_valid ? sat_acc(load_sum) : xs_comp_state.x0;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      frame_mark_q <= '0;
      set_mark_q <= '0;
    end else if (sched_comp_xs_load_q && !sched_comp_preload_q.valid) begin
      frame_mark_q <= x0_load;
    end else if (sched_comp_mark_q.frame && !sched_comp_preload_q.valid) begin
      frame_mark_q <= x0_q;
      if (sched_comp_mark_q.set_start) begin
        set_mark_q <= frame_mark_q;
      end
    end
  end

  // Commit, preload and mirror load
  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      x0_q <= '0;
      x1_q <= '0;
      x2_q <= '0;
    end else if (sched_comp_preload_q.valid) begin
      x0_q <= acc_t'({sched_comp_preload_q.duty, STATE_FRAC'(0)});
      x1_q <= '0;
      x2_q <= '0;
    end else if (sched_comp_xs_load_q) begin
      // A tracking standby keeps its own fast branches, which are current, where the
      // snapshot's are a set time old
      x0_q <= x0_load;
      if (!sched_comp_xs_track_q) begin
        x1_q <= xs_comp_state.x1;
        x2_q <= xs_comp_state.x2;
      end
    end else if (sched_comp_commit) begin
      x0_q <= x0_commit;
      x1_q <= x1_next_q;
      x2_q <= branch_next;
    end
  end

  assign comp_clamp_sum_s5  = sum_s5_q;
  assign comp_xs_x0 = x0_q;
  assign comp_xs_x1 = x1_q;
  assign comp_xs_x2 = x2_q;
  assign comp_avp_product_q = product_b_q;

endmodule
