// Bound checker for the sequencer
module tk_seq_checker
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_seq_t cfg_seq_cfg,
    input ref_mv_t adc_ref_code,
    input seq_ctrl_t seq_all_ctrl,
    input duty_preload_t seq_vloop_preload,
    input ref_ff_t seq_vloop_ff,
    input seq_status_t seq_all_status,
    input logic pgood,
    input logic own_all_drive,
    input logic xs_takeover,
    input logic xs_follow,
    input ref_mv_t xs_mirror_ref,
    input logic xs_pending
);

  logic running;

  assign running = seq_all_ctrl.state inside {SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};

  // Power-good
  a_pgood_only_regulate :
  assert property (@(posedge clk) disable iff (!rst_n) pgood |-> seq_all_ctrl.state == SEQ_REGULATE);

  a_pgood_status :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_status.pgood == pgood);

  // Run, hold and diode emulation
  a_run_states :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_ctrl.run == running);

  a_hold_states :
  assert property (@(posedge clk) disable iff (!rst_n) !running |-> seq_all_ctrl.hold);

  a_diode_only_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_ctrl.diode_emul |-> seq_all_ctrl.state == SEQ_RAMP);

  // Reference steps: PREBIAS entry, ramp start, and a jump of more than 1 mV while running
  logic ref_jump;
  logic prebias_entry;
  logic ramp_start;
  logic past_valid_q;
  logic past_running_q;
  ref_mv_t past_ref_q;
  seq_state_e past_state_q;
  logic xs_near;
  logic [1:0] past_xs_q;
  logic [1:0] past2_xs_q;
  logic [1:0] past3_xs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      past_running_q <= 1'b0;
      past_ref_q <= '0;
      past_state_q <= SEQ_OFF;
      past_xs_q <= 2'b00;
      past2_xs_q <= 2'b00;
      past3_xs_q <= 2'b00;
    end else begin
      past_xs_q <= {xs_follow, xs_pending};
      past2_xs_q <= past_xs_q;
      past3_xs_q <= past2_xs_q;
      past_valid_q <= 1'b1;
      past_running_q <= running;
      past_ref_q <= adc_ref_code;
      past_state_q <= seq_all_ctrl.state;
    end
  end

  assign ref_jump = running && past_running_q && (({1'b0, adc_ref_code} > {1'b0, past_ref_q} +
      (REF_W + 1)'(1)) || ({1'b0, past_ref_q} > {1'b0, adc_ref_code} + (REF_W + 1)'(1)));
  assign prebias_entry = seq_all_ctrl.state == SEQ_PREBIAS && past_state_q != SEQ_PREBIAS;
  assign ramp_start = seq_all_ctrl.state == SEQ_RAMP && past_state_q == SEQ_PREBIAS;
  assign xs_near = xs_follow || xs_pending || past_xs_q != 2'b00 || past2_xs_q != 2'b00 ||
      past3_xs_q != 2'b00;

  a_ref_step_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !xs_near |->
        seq_all_ctrl.ref_step == (prebias_entry || ramp_start || ref_jump));

  // Near a takeover or while a standby follows the mirror, a step may also
  // come from a mirrored reference move
  a_ref_step_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && xs_near && seq_all_ctrl.ref_step |->
        prebias_entry || ramp_start || ref_jump || adc_ref_code != past_ref_q);

  // While running, hold is high only in the first period of a start in CCM,
  // and it falls with the full preload
  logic [CNT_W:0] since_start_q;
  logic past_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '0;
      past_hold_q <= 1'b1;
    end else begin
      past_hold_q <= seq_all_ctrl.hold;
      if (!running) begin
        since_start_q <= '0;
      end else if (ramp_start) begin
        since_start_q <= (CNT_W + 1)'(1);
      end else if (since_start_q != '1) begin
        since_start_q <= since_start_q + (CNT_W + 1)'(1);
      end
    end
  end

  a_hold_first_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && seq_all_ctrl.hold |->
        ramp_start || (past_hold_q && since_start_q < {1'b0, cfg_seq_cfg.period}));

  a_hold_release :
  assert property (@(posedge clk) disable iff (!rst_n)
    running && past_running_q && past_hold_q && !seq_all_ctrl.hold |-> seq_vloop_preload.valid);

  // A preload comes with the ramp start, or one period later in a start in CCM
  a_preload_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_vloop_preload.valid |-> running && (seq_all_ctrl.ref_step || $past(
      running
  )));

  // A ramp from the measured output after a takeover takes its preload a cycle later
  a_ramp_start_preload :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_ctrl.ref_step && seq_all_ctrl.state == SEQ_RAMP && !past_running_q |->
        ##[0:1] seq_vloop_preload.valid);

  // Feed-forward while running in CCM: a step in every cycle in which the
  // reference differs from the reported one, which then moves 1 mV toward it
  logic past_diode_q;
  logic ff_live;
  logic ff_due;
  ref_mv_t reported_q;

  assign ff_live = past_valid_q && past_running_q && running && !past_diode_q &&
      !seq_all_ctrl.diode_emul;
  assign ff_due = ff_live && adc_ref_code != reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_diode_q <= 1'b0;
      reported_q <= '0;
    end else begin
      past_diode_q <= seq_all_ctrl.diode_emul;
      if (!ff_live) begin
        reported_q <= adc_ref_code;
      end else if (ff_due && adc_ref_code < reported_q) begin
        reported_q <= reported_q - REF_W'(1);
      end else if (ff_due) begin
        reported_q <= reported_q + REF_W'(1);
      end
    end
  end

  a_feed_forward_due :
  assert property (@(posedge clk) disable iff (!rst_n) seq_vloop_ff.valid == ff_due);

  a_feed_forward_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_vloop_ff.valid |-> seq_vloop_ff.step[REF_FF_W-1] == (adc_ref_code < reported_q));

  a_idle_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !running && !xs_pending && !$past(xs_follow) |-> adc_ref_code == REF_W'(512));

  a_standby_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !running && !xs_pending && $past(xs_follow) |->
    adc_ref_code == $past(xs_mirror_ref));

  a_pending_standby :
  assert property (@(posedge clk) disable iff (!rst_n)
    xs_pending |-> seq_all_ctrl.state == SEQ_STANDBY && seq_all_ctrl.hold);

  // A controller that does not drive cannot ramp. The takeover strobe comes
  // a cycle before the drive.
  a_drive_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !own_all_drive && !xs_takeover |=> !running);

  a_ramp_slope :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(
      running
  ) && !cfg_seq_cfg.track_en && !$past(
      cfg_seq_cfg.track_en
  ) |-> (adc_ref_code == $past(
      adc_ref_code
  ) || adc_ref_code == $past(
      adc_ref_code
  ) + REF_W'(1) || adc_ref_code == $past(
      adc_ref_code
  ) - REF_W'(1)));

  a_status_ref :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_status.ref_mv == adc_ref_code);

  // Exits
  a_latched_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_all_ctrl.state
  ) == SEQ_LATCHED && seq_all_ctrl.state != SEQ_LATCHED |-> seq_all_ctrl.state == SEQ_OFF);

  a_hiccup_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_all_ctrl.state
  ) == SEQ_HICCUP && seq_all_ctrl.state !=
      SEQ_HICCUP |-> seq_all_ctrl.state inside {SEQ_PREBIAS, SEQ_OFF, SEQ_LATCHED});

  a_stop_exit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      seq_all_ctrl.state
  ) == SEQ_STOP && seq_all_ctrl.state == SEQ_OFF && $past(own_all_drive) |-> $past(
      adc_ref_code
  ) == '0);

endmodule
