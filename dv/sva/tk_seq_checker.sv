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
    input seq_status_t seq_all_status,
    input logic pgood,
    input logic own_all_drive,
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
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_ctrl.hold == !running);

  a_diode_only_ramp :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_ctrl.diode_emul |-> seq_all_ctrl.state == SEQ_RAMP);

  // Reference steps
  a_ref_step_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_ctrl.ref_step |=>
    !seq_all_ctrl.ref_step || (!running && (adc_ref_code != $past(adc_ref_code) ||
                                            seq_all_ctrl.state == SEQ_PREBIAS)));

  a_ref_step_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_ctrl.ref_step |-> seq_all_ctrl.state inside {SEQ_PREBIAS, SEQ_RAMP} ||
    (!running && adc_ref_code != $past(adc_ref_code)));

  a_preload_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_vloop_preload.valid |-> seq_all_ctrl.ref_step && seq_all_ctrl.state == SEQ_RAMP);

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

  // A controller that does not drive cannot ramp
  a_drive_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !own_all_drive |=> !running);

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
