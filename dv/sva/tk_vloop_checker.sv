// Bound checker for the voltage loop
module tk_vloop_checker
  import tk_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input err_sample_t vloop_all_err_s2,
    input duty_preload_t vloop_dpwm_duty_s6,
    input logic vloop_gate_en,
    input logic vloop_cfg_idle,
    input logic hold_any,
    input logic pm_vloop_hold,
    input logic preload_any,
    input logic preload_apply,
    input logic xs_load_request,
    input logic xs_load_apply,
    input logic xs_load_track,
    input vloop_xs_state_t xs_load_state,
    input acc_t set_mark,
    input logic set_mark_valid,
    input logic [3:0] step,
    input logic commit,
    input acc_t x0,
    input acc_t x1,
    input acc_t x2,
    input acc_t path_term,
    input acc_t state_sum,
    input acc_t sum_s5,
    input acc_t integ_increment,
    input acc_t x0_next,
    input logic integ_blocked,
    input acc_t pole_term,
    input acc_t drive_term,
    input acc_t branch_next,
    input acc_t partial_term,
    input acc_t state_sum_next,
    input logic ff_request,
    input logic ff_apply,
    input logic ff_limited,
    input acc_t ff_sum,
    input acc_t x0_pending,
    input acc_t x0_commit
);

  // A saturating add never gives a sign that differs from both operands
  function automatic logic wrapped(input acc_t a, input acc_t b, input acc_t sum);
    return (a[ACC_W-1] == b[ACC_W-1]) && (sum[ACC_W-1] != a[ACC_W-1]);
  endfunction

  logic drop;

  assign drop = hold_any | preload_any;

  // No wrap at any adder
  a_path_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) step == 4'd4 |=> !wrapped(
      $past(path_term), $past(state_sum), sum_s5
  ));

  a_integrator_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) step == 4'd6 && !integ_blocked |-> !wrapped(
      x0, integ_increment, x0_next
  ));

  a_branch_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) step inside {4'd8, 4'd10} |-> !wrapped(
      pole_term, drive_term, branch_next
  ));

  a_feed_forward_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !ff_limited |-> !wrapped(
      x0_pending, ff_sum, x0_commit
  ));

  a_state_sum_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !wrapped(
      x0, x1, partial_term
  ) && !wrapped(
      partial_term, x2, state_sum_next
  ));

  // Latency of a sample that runs with no hold
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    adc_valid && (step == 4'd0 || step == 4'd11) ##1 !drop ##1 (vloop_all_err_s2.valid && !drop)
    ##1 !drop [*3] |=> vloop_dpwm_duty_s6.valid);

  a_filtered_cycle2 :
  assert property (@(posedge clk) disable iff (!rst_n) vloop_all_err_s2.valid |-> $past(
      adc_valid, 2
  ));

  a_duty_source :
  assert property (@(posedge clk) disable iff (!rst_n) vloop_dpwm_duty_s6.valid |-> $past(
      adc_valid, 6
  ) || $past(
      preload_any, 2
  ));

  // Hold freezes the states and stops duty updates
  a_hold_freezes_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_any && !preload_apply && !xs_load_apply |=> $stable(
      x0
  ) && $stable(
      x1
  ) && $stable(
      x2
  ));

  a_hold_no_duty :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_any |=> !vloop_dpwm_duty_s6.valid || $past(
      preload_any, 2
  ));

  a_states_move_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit && !preload_apply && !xs_load_apply |=> $stable(
      x0
  ) && $stable(
      x1
  ) && $stable(
      x2
  ));

  // Clock gate off under the phase manager's hold
  a_gate_off_in_pm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pm_vloop_hold && !preload_any && !preload_apply && !xs_load_request && !ff_request |=>
    !vloop_gate_en);

  a_gate_covers_work :
  assert property (@(posedge clk) disable iff (!rst_n)
    step inside {[4'd2 : 4'd11]} || preload_apply || xs_load_apply || ff_apply |-> vloop_gate_en);

  // Mirror load
  a_xs_load_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n) xs_load_apply |-> !commit);

  // The mirrored x0 plus our own movement since the set mark
  function automatic acc_t marked_x0(input acc_t mirrored, input acc_t now, input acc_t mark,
                                     input logic valid);
    longint sum;
    if (!valid) return mirrored;
    sum = longint'(mirrored) + longint'(now) - longint'(mark);
    if (sum > longint'(ACC_MAX)) return ACC_MAX;
    if (sum < longint'(ACC_MIN)) return ACC_MIN;
    return acc_t'(sum);
  endfunction

  a_xs_load_states :
  assert property (@(posedge clk) disable iff (!rst_n) xs_load_apply && !preload_apply |=>
    x0 == marked_x0(
      $past(xs_load_state.x0), $past(x0), $past(set_mark), $past(set_mark_valid)
  ) && x1 == ($past(xs_load_track) ? $past(x1) : $past(xs_load_state.x1)) &&
    x2 == ($past(xs_load_track) ? $past(x2) : $past(xs_load_state.x2)));

  a_idle_means_no_sample :
  assert property (@(posedge clk) disable iff (!rst_n) vloop_cfg_idle |-> step == 4'd0);

endmodule
