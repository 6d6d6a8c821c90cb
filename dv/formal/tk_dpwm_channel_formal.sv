// Proof harness of one DPWM channel with every input free
//
// The timing settings are held from reset on and kept small. Every other
// input, the master count included, may take any value in any cycle. The
// role, bias, ready and ownership inputs are the next values of their source
// flops, which the harness holds as the top does.
module tk_dpwm_channel_formal
  import tk_pkg::*;
#(
    parameter int unsigned MAX_SETTING = 7
) (
    input logic clk,
    input logic rst_n,

    // Settings, held after reset
    input logic [3:0] dead,
    input logic [5:0] min_on,
    input logic [5:0] min_off,
    input logic dither_en,

    input count_t master_count,
    input count_t master_half,
    input count_t on_max,
    input logic [CNT_W+DUTY_FRAC_W-1:0] offset_q4,
    input duty_t duty,
    input logic duty_fresh,
    input role_e role_next,
    input logic bias_next,
    input logic ready_next,
    input logic own_next,
    input logic xs_stop,
    input logic xs_pending,
    input logic seq_run,
    input logic seq_diode_emul,
    input logic skip_mode,
    input logic skip_fire,
    input count_t skip_on,
    input logic oc_fast,
    input logic neg_limit,
    input logic izero,
    input logic allon,
    input logic blank,
    input logic shutdown,
    input logic ov_hold
);

  localparam int unsigned RUN_W = 7;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic started_q = 1'b0;
  logic [3:0] dead_q = '0;
  logic [5:0] min_on_q = '0;
  logic [5:0] min_off_q = '0;
  logic stage_pwm;
  logic stage_pwm_en;
  logic allowed;
  logic allowed_next;
  logic allowed_next_q;
  role_e role;
  logic bias_en;
  logic ready;
  logic own_drive;
  logic is_high;
  logic is_tri;
  logic bias_q;
  logic cut_q;
  logic was_high_q;
  logic was_tri_q;
  logic after_high_q;
  logic [RUN_W-1:0] high_run_q;
  logic [RUN_W-1:0] gap_run_q;
  logic [RUN_W-1:0] tri_run_q;

  // Every trace starts in reset, settings fixed from there
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    dead_q <= dead;
    min_on_q <= min_on;
    min_off_q <= min_off;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end else begin
      a_dead_held : assume (dead == dead_q);
      a_min_on_held : assume (min_on == min_on_q);
      a_min_off_held : assume (min_off == min_off_q);
    end
    a_dead_small : assume (dead <= 4'(MAX_SETTING));
    a_min_on_small : assume (min_on <= 6'(MAX_SETTING));
    a_min_off_small : assume (min_off <= 6'(MAX_SETTING));
  end

  // Source flops of the gate inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      role <= ROLE_OFF;
      bias_en <= 1'b0;
      ready <= 1'b0;
      own_drive <= 1'b0;
    end else begin
      role <= role_next;
      bias_en <= bias_next;
      ready <= ready_next;
      own_drive <= own_next;
    end
  end

  tk_dpwm_channel u_channel (
      .clk(clk),
      .rst_n(rst_n),
      .master_all_count(master_count),
      .master_all_half(master_half),
      .master_all_dead(dead),
      .master_all_min_on(min_on),
      .master_all_min_off(min_off),
      .master_all_on_max(on_max),
      .master_all_dither_en(dither_en),
      .offset_chan_q4(offset_q4),
      .mixer_chan_duty(duty),
      .mixer_chan_fresh(duty_fresh),
      .pm_dpwm_role(role),
      .pm_dpwm_role_next(role_next),
      .pm_dpwm_bias_en(bias_en),
      .pm_dpwm_bias_next(bias_next),
      .sync_dpwm_ready(ready),
      .sync_dpwm_ready_next(ready_next),
      .own_dpwm_drive(own_drive),
      .own_dpwm_drive_next(own_next),
      .xs_dpwm_stop(xs_stop),
      .xs_dpwm_pending(xs_pending),
      .seq_dpwm_run(seq_run),
      .seq_dpwm_diode_emul(seq_diode_emul),
      .pm_dpwm_skip_mode(skip_mode),
      .pm_dpwm_skip_fire(skip_fire),
      .pm_dpwm_skip_on(skip_on),
      .bal_dpwm_oc_fast(oc_fast),
      .bal_dpwm_neg_limit(neg_limit),
      .bal_dpwm_izero(izero),
      .trans_dpwm_allon(allon),
      .trans_dpwm_blank(blank),
      .prot_dpwm_shutdown(shutdown),
      .prot_dpwm_ov_hold(ov_hold),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .chan_all_switching(),
      .chan_mixer_latched(),
      .chan_tmr_err()
  );

  // Run lengths at the pins
  assign is_high = stage_pwm_en && stage_pwm;
  assign is_tri = !stage_pwm_en;
  assign allowed = (role == ROLE_ACTIVE || role == ROLE_JOINING || role == ROLE_SHED) &&
      ready && bias_en && bias_q && own_drive;

  // What the gate's inputs allow for the pin flops' next value
  assign allowed_next = (role_next == ROLE_ACTIVE || role_next == ROLE_JOINING ||
                         role_next == ROLE_SHED) && ready_next && bias_next && bias_en && own_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bias_q <= 1'b0;
      allowed_next_q <= 1'b0;
      cut_q <= 1'b0;
      was_high_q <= 1'b0;
      was_tri_q <= 1'b1;
      after_high_q <= 1'b0;
      high_run_q <= '0;
      gap_run_q <= '0;
      tri_run_q <= '0;
    end else begin
      bias_q <= bias_en;
      allowed_next_q <= allowed_next;
      cut_q <= shutdown || neg_limit || !allowed;
      was_high_q <= is_high;
      was_tri_q <= is_tri;
      high_run_q <= !is_high ? '0 : (high_run_q == RUN_MAX) ? RUN_MAX : high_run_q + 1'b1;
      gap_run_q <= is_high ? '0 : (gap_run_q == RUN_MAX) ? RUN_MAX : gap_run_q + 1'b1;
      tri_run_q <= !is_tri ? '0 : (tri_run_q == RUN_MAX) ? RUN_MAX : tri_run_q + 1'b1;
      if (is_high) begin
        after_high_q <= 1'b1;
      end else if (!is_tri) begin
        after_high_q <= 1'b0;
      end
    end
  end

  // Closed gate, pulse bounds and dead time at the pins
  always_comb begin
    if (rst_n) begin
      a_gate : assert (!stage_pwm_en || allowed);
      a_pin_flop : assert (!stage_pwm_en || allowed_next_q);
      a_pwm_needs_en : assert (!stage_pwm || stage_pwm_en);
      a_min_on : assert (!(was_high_q && !is_high && !cut_q && allowed) ||
                         high_run_q >= RUN_W'(min_on_q));
      a_min_off : assert (!(is_high && !was_high_q) || gap_run_q >= RUN_W'(min_off_q));
      a_dead_before : assert (!(is_high && !was_high_q && dead_q != '0) ||
                              (was_tri_q && tri_run_q >= RUN_W'(dead_q)));

      // Pulses of the longest settings do occur
      c_pulse_end : cover (was_high_q && !is_high && !cut_q && allowed &&
                           min_on_q == 6'(MAX_SETTING));
      c_pulse_start : cover (is_high && !was_high_q && dead_q == 4'(MAX_SETTING) &&
                             min_off_q == 6'(MAX_SETTING));

      // A closed gate tri-states a high pin in its own cycle
      c_gate_cut : cover (was_high_q && is_tri && !allowed && !cut_q);
      a_dead_after : assert (!(stage_pwm_en && !stage_pwm && dead_q != '0 &&
                               (was_high_q || (was_tri_q && after_high_q))) ||
                             (was_tri_q && tri_run_q >= RUN_W'(dead_q)));
    end
  end

endmodule
