// Unit testbench for the transient path
`timescale 1ns / 1ps

module tb_transient;
  import tk_pkg::*;

  localparam int unsigned SAMPLE_GAP = 16;
  localparam int unsigned DUTY_DELAY = 4;
  localparam int unsigned WATCHDOG = 200000;
  localparam int ANSWER_RISE = 64;
  localparam int ANSWER_FALL = 48;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cfg_transient_t cfg;
  err_sample_t err_s2;
  duty_preload_t duty_s6;
  seq_ctrl_t seq;
  seq_status_t seq_status;
  pm_dpwm_t pm_ctrl;
  logic [3:0] n_active;
  role_e [LARGE_NUM_CH-1:0] roles;
  itot_t itotal;
  logic handover;
  trans_ctrl_t ctrl;
  duty_preload_t preload;
  trans_status_t status;
  logic tmr_err;

  tk_transient dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_trans_cfg(cfg),
      .vloop_all_err_s2(err_s2),
      .vloop_dpwm_duty_s6(duty_s6),
      .seq_all_ctrl(seq),
      .seq_all_status(seq_status),
      .pm_dpwm_ctrl(pm_ctrl),
      .pm_dpwm_n_active(n_active),
      .pm_all_role(roles),
      .bal_all_itotal(itotal),
      .xs_trans_handover(handover),
      .trans_all_ctrl(ctrl),
      .trans_vloop_preload(preload),
      .trans_cfg_status(status),
      .trans_scrub_tmr_err(tmr_err)
  );

  always #6.25 clk = ~clk;

  int unsigned errors = 0;
  string test_name;
  int unsigned loop_duty = 600;

  // Duties sent outside an override, for the duty before the event
  int duty_log[$] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  function automatic int log_mean(input int skip);
    int sum = 0;
    for (int i = duty_log.size() - 8 - skip; i < duty_log.size() - skip; i++) sum += duty_log[i];
    return sum >>> 3;
  endfunction

  // Mean of the last eight, kept within ANSWER_RISE above and ANSWER_FALL below the mean of the
  // eight before them, or at that mean after a lost phase
  bit phase_lost = 1'b0;

  function automatic int mean_duty();
    int recent;
    int earlier;
    int rise;
    int fall;
    recent  = log_mean(0);
    earlier = log_mean(8);
    rise    = phase_lost ? 0 : ANSWER_RISE;
    fall    = phase_lost ? 0 : ANSWER_FALL;
    if (recent > earlier + rise) return earlier + rise;
    if (recent < earlier - fall) return earlier - fall;
    return recent;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("%0t %s: %s", $time, test_name, msg);
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Override and preload observation
  int unsigned allon_cycles = 0;
  int unsigned blank_cycles = 0;
  int unsigned event_pulses = 0;
  int unsigned preloads = 0;
  duty_t last_preload;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl.allon) allon_cycles++;
      if (ctrl.blank) blank_cycles++;
      if (ctrl.event_pulse) event_pulses++;
      if (preload.valid) begin
        preloads++;
        last_preload = preload.duty;
      end
      if (ctrl.hold !== (ctrl.allon || ctrl.blank)) fail("hold differs from the override");
      if (ctrl.allon && ctrl.blank) fail("allon and blank together");
    end
  end

  // One filtered sample, then the compensator's duty a few cycles later unless held
  task automatic send(input int err, input logic seed = 1'b0);
    err_s2.valid = 1'b1;
    err_s2.seed  = seed;
    err_s2.err   = adc_err_t'(err);
    step();
    err_s2 = '0;
    step(DUTY_DELAY - 1);
    if (!ctrl.hold) begin
      duty_s6.valid = 1'b1;
      duty_s6.duty  = duty_t'(loop_duty);
      duty_log.push_back(int'(loop_duty));
    end
    step();
    duty_s6 = '0;
    step(SAMPLE_GAP - DUTY_DELAY - 1);
  endtask

  function automatic int expected_handback(input int mean, input int load_start,
                                           input int load_end);
    int step_value;
    int value;
    step_value = $floor(real'(load_end - load_start) / real'(1 << cfg.load_shift));
    value = mean + step_value;
    if (value < 0) value = 0;
    if (value > 4095) value = 4095;
    return value;
  endfunction

  task automatic set_defaults();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.level_thr = 9'd20;
    cfg.slope_thr = 8'd12;
    cfg.load_shift = 4'd4;
    cfg.allon_max = 8'd160;
    cfg.blank_max = 8'd64;
    cfg.rearm_samples = 8'd8;
    err_s2 = '0;
    duty_s6 = '0;
    seq = '0;
    seq.state = SEQ_REGULATE;
    seq.run = 1'b1;
    seq_status = '0;
    seq_status.state = SEQ_REGULATE;
    seq_status.pgood = 1'b1;
    pm_ctrl = '0;
    n_active = 4'd6;
    for (int ch = 0; ch < LARGE_NUM_CH; ch++) begin
      roles[ch] = (ch < 6) ? ROLE_ACTIVE : ROLE_SPARE;
    end
    itotal = itot_t'(600);
    handover = 1'b0;
  endtask

  // Seed, then the samples in the band that arm the detector and fill the duty history
  task automatic settle();
    send(0, 1'b1);
    repeat (cfg.rearm_samples + 16) send(1);
  endtask

  task automatic clear_counts();
    allon_cycles = 0;
    blank_cycles = 0;
    event_pulses = 0;
    preloads = 0;
  endtask

  // Scenarios
  task automatic test_drop();
    int duty_held;
    settle();
    duty_held = mean_duty();
    clear_counts();

    // Step down of the output: slope and level above the thresholds
    err_s2.valid = 1'b1;
    err_s2.err   = adc_err_t'(1 + cfg.slope_thr + 10);
    step();
    err_s2 = '0;
    if (!ctrl.allon || !ctrl.hold || !ctrl.event_pulse) fail("all-on not started at once");
    step();
    if (ctrl.event_pulse) fail("event pulse longer than a cycle");
    itotal = itot_t'(600 + 480);
    loop_duty = 900;

    // Output still low: all-on ends on its time limit
    step(cfg.allon_max + 4);
    if (allon_cycles != cfg.allon_max) begin
      fail($sformatf("all-on for %0d cycles, expected %0d", allon_cycles, cfg.allon_max));
    end
    if (preloads != 1 || last_preload !== duty_t'(expected_handback(duty_held, 600, 1080))) begin
      fail($sformatf(
           "handback %0d preloads, duty %0d, expected %0d",
           preloads,
           last_preload,
           expected_handback(
               duty_held, 600, 1080
           )
           ));
    end
    if (status.event_count != 16'd1) fail("event count");
  endtask

  task automatic test_drop_zero_cross();
    int unsigned start_cycles;
    settle();
    clear_counts();
    send(40);
    if (allon_cycles == 0) fail("all-on not started");
    itotal = itot_t'(600 - 300);

    // The next sample below zero ends it, with a lower load in the handback
    start_cycles = allon_cycles;
    send(-3);
    if (ctrl.allon) fail("all-on after the zero crossing");
    if (allon_cycles != SAMPLE_GAP) begin
      fail($sformatf("all-on for %0d cycles, expected %0d", allon_cycles, SAMPLE_GAP));
    end
    if (preloads != 1 || last_preload !== duty_t'(expected_handback(mean_duty(), 600, 300))) begin
      fail($sformatf(
           "handback duty %0d, expected %0d", last_preload, expected_handback(mean_duty(), 600, 300)
           ));
    end
  endtask

  task automatic test_rise();
    settle();
    clear_counts();
    send(-40);
    if (blank_cycles == 0 || allon_cycles != 0) fail("blank not started");
    send(-44);
    send(-48);
    send(-52);
    step(cfg.blank_max);
    if (blank_cycles != cfg.blank_max) begin
      fail($sformatf("blank for %0d cycles, expected %0d", blank_cycles, cfg.blank_max));
    end
    if (preloads != 1) fail("no handback after blank");

    // A rise that crosses zero ends it early
    repeat (cfg.rearm_samples + 1) send(0);
    clear_counts();
    send(-40);
    send(2);
    if (blank_cycles != SAMPLE_GAP) fail($sformatf("blank for %0d cycles", blank_cycles));

    // So does a sample that stops falling while still below zero
    repeat (cfg.rearm_samples + 1) send(0);
    clear_counts();
    send(-40);
    send(-40);
    if (blank_cycles != SAMPLE_GAP) fail($sformatf("blank for %0d cycles", blank_cycles));
    if (preloads != 1) fail("no handback after the slope end");
  endtask

  task automatic test_thresholds();
    settle();
    clear_counts();

    // Slope one below its threshold
    send(1 + cfg.slope_thr - 1 + 0);
    if (event_pulses != 0) fail("event with the slope below its threshold");
    send(1);

    // Level one below its threshold with a large slope, both ways
    send(-5);
    send(cfg.level_thr - 1);
    send(1);
    if (event_pulses != 0) fail("event with the level below its threshold");
    send(1);

    // Both exactly at their thresholds
    send(cfg.level_thr - cfg.slope_thr);
    send(cfg.level_thr);
    if (event_pulses != 1 || allon_cycles == 0) fail("no event at exactly the thresholds");
    send(-1);

    // Only the sample that crosses the level starts an override, both ways
    repeat (cfg.rearm_samples + 1) send(0);
    clear_counts();
    send(cfg.level_thr - 1);
    send(cfg.level_thr - 1 + cfg.slope_thr - 1);
    send(cfg.level_thr - 1 + 2 * cfg.slope_thr - 1);
    if (event_pulses != 0) fail("all-on on a sample after the crossing");
    send(cfg.level_thr - 1);
    send(cfg.level_thr - 1 + cfg.slope_thr);
    if (event_pulses != 1 || allon_cycles == 0) fail("no all-on on the crossing sample");
    send(-1);
    repeat (cfg.rearm_samples + 1) send(0);
    clear_counts();
    send(-cfg.level_thr + 1);
    send(-cfg.level_thr + 1 - cfg.slope_thr + 1);
    send(-cfg.level_thr + 1 - 2 * cfg.slope_thr + 1);
    if (event_pulses != 0) fail("blank on a sample after the crossing");
    send(-cfg.level_thr + 1);
    send(-cfg.level_thr + 1 - cfg.slope_thr);
    if (event_pulses != 1 || blank_cycles == 0) fail("no blank on the crossing sample");
    send(1);

    // Blank at exactly its thresholds
    repeat (cfg.rearm_samples + 1) send(0);
    clear_counts();
    send(-cfg.level_thr + cfg.slope_thr);
    send(-cfg.level_thr);
    if (event_pulses != 1 || blank_cycles == 0) fail("no blank at exactly the thresholds");
  endtask

  task automatic test_rearm();
    settle();
    clear_counts();
    send(40);
    send(-1);
    if (event_pulses != 1) fail("first event");

    // Steps inside the rearm window are ignored, up to the follow-up level of the all-on
    for (int i = 0; i < cfg.rearm_samples - 1; i++) begin
      send((i % 2 == 0) ? 59 : -60);
    end
    if (event_pulses != 1) fail($sformatf("%0d events inside the rearm window", event_pulses));

    // The window needs the full count of samples inside the band
    for (int i = 0; i < cfg.rearm_samples - 1; i++) begin
      send((i % 2 == 0) ? cfg.level_thr - 1 : -cfg.level_thr + 1);
    end
    send(-cfg.level_thr + 1 - cfg.slope_thr);
    send(cfg.level_thr + cfg.slope_thr);
    if (event_pulses != 1) fail("event before the window had its samples in the band");

    // A sample at the level restarts the count
    for (int i = 0; i < cfg.rearm_samples - 1; i++) send(0);
    send(cfg.level_thr);
    send(0);
    send(cfg.level_thr + cfg.slope_thr);
    if (event_pulses != 1) fail("event after a sample at the level restarted the count");
    for (int i = 0; i < cfg.rearm_samples - 1; i++) send(0);
    send(cfg.level_thr + cfg.slope_thr);
    if (event_pulses != 1) fail("window ended a sample early");
    for (int i = 0; i < cfg.rearm_samples; i++) send(0);
    send(cfg.level_thr + cfg.slope_thr);
    if (event_pulses != 2) fail("no event after the rearm window");
  endtask

  // All-on ends at the first sample after the one that started it, rising or not
  task automatic test_sample_end();
    settle();
    clear_counts();
    send(40);
    itotal = itot_t'(600 + 300);
    send(41);
    if (ctrl.allon || ctrl.hold) fail("all-on kept after a rising sample");
    if (allon_cycles != SAMPLE_GAP) begin
      fail($sformatf("all-on for %0d cycles, expected %0d", allon_cycles, SAMPLE_GAP));
    end
    if (preloads != 1 || last_preload !== duty_t'(expected_handback(mean_duty(), 600, 900))) begin
      fail($sformatf(
           "handback duty %0d, expected %0d", last_preload, expected_handback(mean_duty(), 600, 900)
           ));
    end

    // A falling sample ends it in the same way
    itotal = itot_t'(600);
    repeat (cfg.rearm_samples) send(0);
    clear_counts();
    send(40);
    send(30);
    if (allon_cycles != SAMPLE_GAP || preloads != 1) fail("all-on kept after a falling sample");
  endtask

  // An error that goes on rising past the level above the all-on's start gets another all-on in
  // the rearm window, handed back from the first one's operating point and load current
  task automatic send_follow_rise();
    send(6);
    send(6);
    send(7);
    send(7);
  endtask

  task automatic test_follow();
    int first_d0;
    int earlier;
    cfg.level_thr = 9'd4;
    cfg.slope_thr = 8'd1;
    cfg.span_thr = 8'd2;
    settle();
    clear_counts();
    send(0);
    send(1);
    send(2);
    send(3);
    first_d0 = mean_duty();
    send(4);
    itotal = itot_t'(700);
    send(5);
    if (event_pulses != 1 || preloads != 1) fail("first all-on");

    // The loop's duty and the total move in the window, which a fresh handback would take
    loop_duty = 700;
    send_follow_rise();
    itotal = itot_t'(900);
    send(8);
    if (event_pulses != 2 || !ctrl.allon) fail("no follow-up all-on at the start plus the level");
    itotal = itot_t'(1000);
    send(9);
    if (preloads != 2 || last_preload !== duty_t'(expected_handback(first_d0, 600, 1000))) begin
      fail($sformatf("follow-up handback %0d, expected %0d", last_preload,
                     expected_handback(first_d0, 600, 1000)));
    end

    // The next one needs the level above the follow-up's own start
    send(9);
    send(10);
    send(10);
    send(11);
    if (event_pulses != 2) fail("follow-up below the level above its own start");
    send(12);
    if (event_pulses != 3) fail("no second follow-up");
    send(13);

    // A span of 1 starts none, and the first falling sample ends the window
    repeat (4) send(15);
    send(16);
    if (event_pulses != 3) fail("follow-up with a span of 1");
    send(13);
    send(14);
    send(15);
    send(15);
    send(16);
    if (event_pulses != 3) fail("follow-up after the error fell");

    // The return to IDLE ends the window, and there only the crossing of the level counts
    loop_duty = 600;
    itotal = itot_t'(600);
    repeat (cfg.rearm_samples + 16) send(0);
    repeat (4) send(3);
    for (int err = 4; err <= 8; err++) send(err);
    if (event_pulses != 3) fail("follow-up level used in IDLE");

    // None after a blank
    repeat (cfg.rearm_samples + 16) send(0);
    clear_counts();
    send(-1);
    send(-2);
    send(-3);
    send(-4);
    send(-5);
    if (event_pulses != 1 || blank_cycles == 0) fail("no blank");
    send(0);
    send(1);
    send(2);
    send(3);
    send(4);
    if (event_pulses != 1) fail("all-on in the rearm window after a blank");

    // After a lost phase the follow-up needs no span size, and it hands back the earlier mean of
    // the first event
    repeat (cfg.rearm_samples + 16) send(0);
    send_ramp();
    clear_counts();
    send(1);
    send(2);
    send(3);
    earlier = log_mean(8);
    first_d0 = mean_duty();
    if (first_d0 == earlier) fail("ramp gives no answer to keep");
    send(4);
    send(5);
    n_active = 4'd5;
    step();
    repeat (4) send(7);
    send(8);
    send(9);
    if (event_pulses != 2 || preloads != 2) fail("no follow-up with a span of 1 after the lost phase");
    if (last_preload !== duty_t'(expected_handback(earlier, 600, 600))) begin
      fail($sformatf("follow-up handback %0d after the lost phase, expected %0d", last_preload,
                     expected_handback(earlier, 600, 600)));
    end
    n_active = 4'd6;
  endtask

  task automatic test_seed();
    settle();
    clear_counts();

    // A seed sample is never tested, and the history restarts from it
    send(-100, 1'b1);
    if (event_pulses != 0) fail("event on a seed sample");
    send(-100);
    if (event_pulses != 0) fail("event against the seeded history");
    send(60);
    if (event_pulses != 1) fail("no event after the seed");
  endtask

  task automatic test_inactive();
    settle();
    clear_counts();
    cfg.enable = 1'b0;
    send(60);
    send(1);
    cfg.enable = 1'b1;
    seq.state  = SEQ_RAMP;
    send(60);
    send(1);
    if (event_pulses != 0) fail("event while inactive");

    // Back in REGULATE the detector arms only after the rearm window
    seq.state = SEQ_REGULATE;
    send(1);
    send(60);
    if (event_pulses != 0) fail("event before the window after arming");
    repeat (cfg.rearm_samples - 1) send(1);
    send(60);
    if (event_pulses != 0) fail("event a sample before the window ended");
    repeat (cfg.rearm_samples) send(1);
    send(60);
    if (!ctrl.allon) fail("all-on not started after the window");

    // Leaving REGULATE ends an override without a handback
    seq.state = SEQ_HICCUP;
    step();
    step();
    if (ctrl.allon || ctrl.hold) fail("override kept outside REGULATE");
    if (preloads != 0) fail("handback outside REGULATE");
  endtask

  // The rise over four samples must also reach span_thr, both ways
  task automatic test_span();
    cfg.span_thr = 8'd30;
    settle();
    clear_counts();
    send(25);
    if (event_pulses != 0) fail("event with the span below its threshold");
    repeat (4) send(1);
    send(31);
    if (event_pulses != 1 || allon_cycles == 0) fail("no all-on with the span at its threshold");
    send(-1);

    repeat (cfg.rearm_samples) send(0);
    clear_counts();
    send(-29);
    if (event_pulses != 0) fail("blank with the span above minus its threshold");
    repeat (4) send(0);
    send(-30);
    if (event_pulses != 1 || blank_cycles == 0) fail("no blank with the span at its threshold");
    send(1);

    // After a seed the span test waits for four samples
    repeat (cfg.rearm_samples) send(0);
    clear_counts();
    send(0, 1'b1);
    repeat (2) send(0);
    send(40);
    if (event_pulses != 0) fail("event with fewer than four samples after the seed");
    repeat (4) send(0);
    send(40);
    if (event_pulses != 1) fail("no event with four samples after the seed");
    send(-1);
    repeat (cfg.rearm_samples) send(0);
    send(0, 1'b1);
    repeat (2) send(0);
    send(-40);
    if (event_pulses != 1) fail("blank with fewer than four samples after the seed");
    send(1);

    // The four samples before the crossing must already move the event's way without a turn
    repeat (cfg.rearm_samples) send(0);
    clear_counts();
    send(0);
    send(6);
    send(2);
    send(4);
    send(34);
    if (event_pulses != 0) fail("all-on after a fall before the crossing");
    send(0);
    send(1);
    send(2);
    send(4);
    send(34);
    if (event_pulses != 1) fail("no all-on after a steady rise");
    send(-1);

    repeat (cfg.rearm_samples) send(0);
    clear_counts();
    send(0);
    send(-6);
    send(-2);
    send(-4);
    send(-34);
    if (event_pulses != 0) fail("blank after a rise before the crossing");
    send(0);
    send(-1);
    send(-2);
    send(-4);
    send(-34);
    if (event_pulses != 1) fail("no blank after a steady fall");
  endtask

  // In pulse skipping the levels are taken from skip_band and no blank starts, and the end of
  // skipping rearms through the window
  task automatic test_skip();
    settle();
    clear_counts();
    pm_ctrl.skip_mode = 1'b1;
    pm_ctrl.skip_band = 9'd40;
    send(1);
    send(50);
    send(1);
    send(-60);
    if (event_pulses != 0) fail("event while pulse skipping");

    // Skip ends: the rearm window comes first
    pm_ctrl.skip_mode = 1'b0;
    send(1);
    send(60);
    if (event_pulses != 0) fail("event right after pulse skipping");
    repeat (cfg.rearm_samples) send(1);
    send(60);
    if (!ctrl.allon) fail("all-on not started after the window");

    // Skip starting during an override ends it without a handback
    pm_ctrl.skip_mode = 1'b1;
    step();
    step();
    if (ctrl.allon || ctrl.hold) fail("override kept while pulse skipping");
    if (preloads != 0) fail("handback when pulse skipping started");
  endtask

  // A drop of the output past the skip band starts an all-on, whose outputs wait for skip_mode
  // to fall
  task automatic test_skip_allon();
    int band;
    band = 4;
    settle();
    clear_counts();
    pm_ctrl.skip_mode = 1'b1;
    pm_ctrl.skip_band = 9'(band);

    // The skip ripple around the band and a rise of the output start nothing
    repeat (4) begin
      send(band - 4);
      send(band - 2);
      send(band);
      send(band + 2);
      send(band + cfg.level_thr - 1);
      send(band);
    end
    send(band - cfg.slope_thr - cfg.level_thr - 10);
    send(band);
    if (event_pulses != 0) fail("override from the skip ripple or a rise in pulse skipping");

    // The sample that reaches band + level_thr rises too slowly, and the next rising one starts
    // the all-on although it does not cross the level
    send(band + cfg.level_thr - cfg.slope_thr + 2);
    send(band + cfg.level_thr);
    if (event_pulses != 0) fail("override from a sample below the slope threshold");
    err_s2.valid = 1'b1;
    err_s2.err   = adc_err_t'(band + cfg.level_thr + cfg.slope_thr);
    step();
    err_s2 = '0;
    if (!ctrl.event_pulse) fail("no event for a drop in pulse skipping");
    if (ctrl.allon || ctrl.hold) fail("all-on while skip_mode is high");
    step();
    if (ctrl.allon || ctrl.hold) fail("all-on while skip_mode is still high");
    pm_ctrl.skip_mode = 1'b0;
    step();
    if (!ctrl.allon || !ctrl.hold) fail("all-on not started once skip_mode fell");

    // It ends as any all-on does, with a handback
    itotal = itot_t'(600 + 160);
    send(band + cfg.level_thr + cfg.slope_thr);
    if (ctrl.allon) fail("all-on kept after a flat sample");
    if (preloads != 1) fail($sformatf("%0d handbacks, expected 1", preloads));
    if (event_pulses != 1) fail($sformatf("%0d events, expected 1", event_pulses));
  endtask

  // Without pgood no override starts, and pgood rising starts the rearm window
  task automatic test_pgood();
    settle();
    clear_counts();
    seq_status.pgood = 1'b0;
    send(1);
    send(60);
    send(1);
    send(-60);
    if (event_pulses != 0) fail("event without pgood");
    seq_status.pgood = 1'b1;
    send(1);
    send(60);
    if (event_pulses != 0) fail("event right after pgood rose");
    repeat (cfg.rearm_samples) send(1);
    send(60);
    if (!ctrl.allon) fail("all-on not started after the window");

    // A drop of pgood during an override does not end it, and the next sample hands back
    seq_status.pgood = 1'b0;
    step(2);
    if (!ctrl.allon) fail("all-on ended by the drop of pgood");
    send(70);
    if (ctrl.allon || preloads != 1) fail("no handback after the all-on with pgood low");
    seq_status.pgood = 1'b1;
  endtask

  // A joining spare, a moving reference and a handover disarm the detector like leaving REGULATE
  task automatic test_join();
    for (int cause = 0; cause < 3; cause++) begin
      settle();
      clear_counts();
      if (cause == 0) pm_ctrl.join_valid = 1'b1;
      else if (cause == 1) seq.ramping = 1'b1;
      else handover = 1'b1;
      send(1);
      send(60);
      send(1);
      send(-60);
      if (event_pulses != 0) fail($sformatf("event while disarmed by cause %0d", cause));
      pm_ctrl.join_valid = 1'b0;
      seq.ramping = 1'b0;
      handover = 1'b0;
      send(1);
      send(60);
      if (event_pulses != 0) fail($sformatf("event right after cause %0d ended", cause));
      repeat (cfg.rearm_samples) send(1);
      send(60);
      if (!ctrl.allon) fail($sformatf("all-on not started after cause %0d", cause));

      // The cause coming back during an override ends it without a handback
      if (cause == 0) pm_ctrl.join_valid = 1'b1;
      else if (cause == 1) seq.ramping = 1'b1;
      else handover = 1'b1;
      step();
      step();
      if (ctrl.allon || ctrl.hold) fail($sformatf("override kept with cause %0d", cause));
      if (preloads != 0) fail($sformatf("handback with cause %0d", cause));
      pm_ctrl.join_valid = 1'b0;
      seq.ramping = 1'b0;
      handover = 1'b0;
    end
  endtask

  // After a drop of the phase count the handback keeps none of the loop's answer, until the count
  // rises again or the detector has armed through its window
  task automatic test_lost();
    loop_duty = 1000;
    settle();
    for (int clear_by = 0; clear_by < 2; clear_by++) begin
      n_active = 4'd5;
      phase_lost = 1'b1;
      send_ramp();
      check_mean_handback(mean_duty(), "after the drop");
      if (mean_duty() != log_mean(8)) fail("model keeps an answer after the drop");
      if (clear_by == 0) begin
        n_active = 4'd6;
        step();
        phase_lost = 1'b0;
        repeat (cfg.rearm_samples + 8) send(0);
      end else begin
        repeat (cfg.rearm_samples + 8) send(0);
        phase_lost = 1'b0;
      end
      send_ramp();
      check_mean_handback(mean_duty(), clear_by == 0 ? "after the rise" : "after the rearm");
      repeat (cfg.rearm_samples + 8) send(0);
    end

    // A rise of the count alone clears it too
    n_active = 4'd4;
    step();
    n_active = 4'd5;
    step();
    send_ramp();
    check_mean_handback(mean_duty(), "after a drop and a rise");
  endtask

  // Four flat samples under the level, then the crossing with a span of 1
  task automatic send_flat_crossing(input int first = 3);
    send(first);
    repeat (3) send(3);
    send(4);
  endtask

  task automatic test_span_retired();
    cfg.level_thr = 9'd4;
    cfg.slope_thr = 8'd1;
    cfg.span_thr = 8'd2;
    settle();
    clear_counts();
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 and no retirement");

    // A shed lowers the count but keeps the span test
    n_active = 4'd5;
    roles[5] = ROLE_SHED;
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 after a shed");

    // So does a spare that is retired
    roles[7] = ROLE_RETIRED;
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 after a spare's retirement");

    // A retirement with the error at 0 keeps the span test
    repeat (4) send(0);
    n_active = 4'd4;
    roles[2] = ROLE_RETIRED;
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 after a retirement at a settled error");

    // With the error above 0 the size is waived, but not the turn
    n_active = 4'd3;
    roles[4] = ROLE_RETIRED;
    send(3);
    send(2);
    send(3);
    send(3);
    send(4);
    if (event_pulses != 0) fail("all-on after a turn with a retired phase");
    send_flat_crossing();
    if (event_pulses != 1 || allon_cycles == 0) fail("no all-on with a span of 1 after a retirement");

    // The return to IDLE clears the waiver
    repeat (cfg.rearm_samples + 2) send(3);
    clear_counts();
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 after the rearm");

    // A rising count clears it too
    send(1);
    n_active = 4'd2;
    roles[3] = ROLE_RETIRED;
    step();
    n_active = 4'd3;
    roles[6] = ROLE_ACTIVE;
    send_flat_crossing();
    if (event_pulses != 0) fail("all-on with a span of 1 after the count rose");
  endtask

  // Eight duties well above the eight before them, with the error in the band
  task automatic send_ramp();
    itotal = itot_t'(600);
    loop_duty = 1000;
    repeat (8) send(0);
    for (int i = 0; i < 8; i++) begin
      loop_duty = 1000 + 3 * i * i;
      send(1);
    end
  endtask

  task automatic test_upset();
    settle();
    clear_counts();
    send(60);
    if (!ctrl.allon) fail("all-on not started");

    // One copy of the state and one of the timer
    force dut.u_state.copy2_q = 2'd0;
    step();
    release dut.u_state.copy2_q;
    force dut.u_timer.copy0_q = 8'hfe;
    step();
    release dut.u_timer.copy0_q;
    if (!ctrl.allon) fail("upset ended the override");
    if (!tmr_err) fail("tmr error not reported");
    step(cfg.allon_max);
    if (allon_cycles != cfg.allon_max) fail($sformatf("all-on for %0d cycles", allon_cycles));
  endtask

  task automatic test_clamp();
    loop_duty = 4090;
    settle();
    repeat (8) send(0);
    clear_counts();
    send(60);
    itotal = itot_t'(4000);
    step(cfg.allon_max + 2);
    if (last_preload !== 12'd4095) fail($sformatf("handback %0d not clamped high", last_preload));
    repeat (cfg.rearm_samples + 1) send(0);
    loop_duty = 10;
    repeat (16) send(0);
    clear_counts();
    send(60);
    itotal = itot_t'(-3000);
    step(cfg.allon_max + 2);
    if (last_preload !== 12'd0) fail($sformatf("handback %0d not clamped low", last_preload));
  endtask

  // Handback from the mean of the last eight duties, within its limits of the eight before
  task automatic test_mean();
    int mean;
    int earlier;
    loop_duty = 400;
    settle();
    repeat (8) send(1);
    for (int i = 0; i < 8; i++) begin
      loop_duty = 400 + i * i;
      send(1);
    end
    mean = 0;
    for (int i = 0; i < 8; i++) mean += 400 + i * i;
    mean = mean >>> 3;
    if (mean != mean_duty()) fail("duty log out of step with the sends");
    check_mean_handback(mean, "inside the bound");

    // A recent mean far above or below the earlier one is cut to the bound
    for (int dir = 0; dir < 2; dir++) begin
      itotal = itot_t'(600);
      loop_duty = 1000;
      repeat (cfg.rearm_samples + 8) send(0);
      for (int i = 0; i < 8; i++) begin
        loop_duty = (dir == 0) ? 1000 + 37 * i * i : 1000 - 9 * i * i;
        send(1);
      end
      earlier = 1000;
      check_mean_handback(earlier + ((dir == 0) ? ANSWER_RISE : -ANSWER_FALL),
                          (dir == 0) ? "cut to the bound above" : "cut to the bound below");
    end

    // The same answer of 56 LSB is kept when the duty rose and cut when it fell
    for (int dir = 0; dir < 2; dir++) begin
      itotal = itot_t'(600);
      loop_duty = 1000;
      repeat (cfg.rearm_samples + 8) send(0);
      loop_duty = (dir == 0) ? 1056 : 944;
      repeat (8) send(1);
      check_mean_handback((dir == 0) ? 1056 : 1000 - ANSWER_FALL,
                          (dir == 0) ? "rise of 56 kept" : "fall of 56 cut");
    end
  endtask

  task automatic check_mean_handback(input int duty_before, input string label);
    if (duty_before != mean_duty()) fail({label, ": duty before the event differs from the log"});
    clear_counts();
    send(60);
    itotal = itot_t'(600 + 512);
    step(cfg.allon_max + 2);
    if (preloads != 1 || last_preload !== duty_t'(duty_before + (512 >> cfg.load_shift))) begin
      fail($sformatf(
           "%s: handback %0d preloads, duty %0d, expected %0d", label, preloads, last_preload,
           duty_before + (512 >> cfg.load_shift)));
    end
  endtask

  // Handback with every load shift, rising and falling load
  task automatic test_load_shift();
    int load_end;
    int expect_duty;
    loop_duty = 1500;
    settle();
    for (int shift = 0; shift < 16; shift++) begin
      for (int dir = 0; dir < 2; dir++) begin
        cfg.load_shift = 4'(shift);
        load_end = (dir == 0) ? 600 + 37 * shift + 301 : 600 - 29 * shift - 257;
        itotal = itot_t'(600);
        repeat (cfg.rearm_samples + 2) send(0);
        clear_counts();
        send(dir == 0 ? 60 : -60);
        itotal = itot_t'(load_end);
        step((dir == 0 ? cfg.allon_max : cfg.blank_max) + 2);
        expect_duty = expected_handback(mean_duty(), 600, load_end);
        if (preloads != 1 || last_preload !== duty_t'(expect_duty)) begin
          fail($sformatf(
               "shift %0d load %0d: %0d preloads, duty %0d, expected %0d",
               shift,
               load_end - 600,
               preloads,
               last_preload,
               expect_duty
               ));
        end
      end
    end
  endtask

  task automatic test_reset();
    settle();
    clear_counts();
    send(60);
    if (!ctrl.allon) fail("all-on not started");

    // Reset during all-on drops the override with no handback
    #2;
    rst_n = 1'b0;
    #1;
    if (ctrl != '0 || preload.valid || status != '0 || tmr_err)
      fail("outputs not cleared by reset");
    step(4);
    rst_n = 1'b1;
    step(4);
    if (ctrl.hold || preloads != 0) fail("override or handback after reset");

    // After reset the detector waits out the rearm window, and with a window of
    // zero the first sample still only loads the history
    clear_counts();
    send(0);
    send(60);
    if (event_pulses != 0) fail("event inside the window after reset");
    cfg.rearm_samples = 8'd0;
    #2;
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(4);
    send(-60);
    if (event_pulses != 0) fail("first sample after reset tested");
    send(60);
    if (event_pulses != 1) fail("no event on the second sample after reset");
  endtask

  initial begin
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    if (!$value$plusargs("test=%s", test_name)) test_name = "drop";
    set_defaults();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    step(2);

    case (test_name)
      "drop": test_drop();
      "load_shift": test_load_shift();
      "drop_zero_cross": test_drop_zero_cross();
      "rise": test_rise();
      "thresholds": test_thresholds();
      "rearm": test_rearm();
      "sample_end": test_sample_end();
      "follow": test_follow();
      "seed": test_seed();
      "inactive": test_inactive();
      "skip": test_skip();
      "skip_allon": test_skip_allon();
      "pgood": test_pgood();
      "join": test_join();
      "lost": test_lost();
      "span": test_span();
      "span_retired": test_span_retired();
      "upset": test_upset();
      "clamp": test_clamp();
      "mean": test_mean();
      "reset": test_reset();
      default: fail("unknown test");
    endcase

    step(4);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s errors=%0d", test_name, errors);
    end
    $finish;
  end

endmodule
