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
    input logic pgood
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

  // Reference steps: PREBIAS entry, ramp start, and a jump of more than 1 mV while running
  logic ref_jump;
  logic prebias_entry;
  logic ramp_start;
  logic past_valid_q;
  logic past_running_q;
  ref_mv_t past_ref_q;
  seq_state_e past_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      past_running_q <= 1'b0;
      past_ref_q <= '0;
      past_state_q <= SEQ_OFF;
    end else begin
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

  a_ref_step_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q |-> seq_all_ctrl.ref_step == (prebias_entry || ramp_start || ref_jump));

  // A preload comes with the ramp start, or one period later in a start in CCM
  a_preload_with_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_vloop_preload.valid |-> running && (seq_all_ctrl.ref_step || $past(
      running
  )));

  a_ramp_start_preload :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_ctrl.ref_step && seq_all_ctrl.state == SEQ_RAMP && !past_running_q |->
        seq_vloop_preload.valid);

  a_idle_reference :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !running |-> adc_ref_code == REF_W'(512));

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
  ) == SEQ_STOP && seq_all_ctrl.state == SEQ_OFF |-> $past(
      adc_ref_code
  ) == '0);

endmodule
