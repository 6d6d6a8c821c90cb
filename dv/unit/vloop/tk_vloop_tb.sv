// Voltage loop unit testbench
`timescale 1ns / 1ps

module tk_vloop_tb;
  import tk_pkg::*;
  import tk_coef_pkg::*;

  localparam int SAMPLE_CYCLES = 16;
  localparam int STALE_GAPS[2] = '{1, 15};
  localparam int OUT_LATENCY = 6;
  localparam int ERR_LATENCY = 2;
  localparam int PRELOAD_LATENCY = 2;
  localparam int Q16 = 65536;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  // One cycle longer than the 192-count period, so the ticks walk through
  // every step of the 16-cycle sample schedule
  localparam int TICK_SPACING = 193;

  logic clk = 1'b0;
  logic rst_n;

  always #6.25 clk = ~clk;

  // DUT
  logic adc_valid;
  adc_err_t adc_error;
  cfg_vloop_t cfg;
  logic coef_rd;
  coef_addr_t coef_addr;
  coef_t coef_data;
  logic cfg_idle;
  seq_ctrl_t seq_ctrl;
  trans_ctrl_t trans_ctrl;
  logic pm_hold;
  duty_preload_t seq_preload;
  ref_ff_t feed_forward;
  duty_preload_t trans_preload;
  duty_preload_t pm_preload;
  itot_t itotal;
  logic period_tick;
  err_sample_t err_s2;
  duty_preload_t duty_s6;
  vloop_status_t status;
  logic gate_en;
  logic tmr_err;
  xs_ctrl_t xs_ctrl;
  xs_mirror_t xs_mirror;
  vloop_xs_state_t xs_state;

  tk_vloop dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_error(adc_error),
      .cfg_vloop_cfg(cfg),
      .vloop_cfg_coef_rd(coef_rd),
      .vloop_cfg_coef_addr(coef_addr),
      .cfg_vloop_coef_data(coef_data),
      .vloop_cfg_idle(cfg_idle),
      .seq_all_ctrl(seq_ctrl),
      .trans_all_ctrl(trans_ctrl),
      .pm_vloop_hold(pm_hold),
      .seq_vloop_preload(seq_preload),
      .trans_vloop_preload(trans_preload),
      .pm_vloop_preload(pm_preload),
      .seq_vloop_ff(feed_forward),
      .bal_all_itotal(itotal),
      .dpwm_all_period_tick(period_tick),
      .bal_vloop_oc_fast('0),
      .pm_vloop_active('0),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .vloop_xs_state(xs_state),
      .vloop_all_err_s2(err_s2),
      .vloop_dpwm_duty_s6(duty_s6),
      .vloop_cfg_status(status),
      .vloop_gate_en(gate_en),
      .vloop_scrub_tmr_err(tmr_err)
  );

  // Coefficient store with the reset banks, read data one cycle later
  coef_t [COEF_WORDS-1:0] banks[COEF_BANKS];

  initial begin
    banks[0] = COEF_BANK0_RESET;
    banks[1] = COEF_BANK1_RESET;
  end

  // Outside a read the port carries a marker word, so a capture in the wrong
  // cycle shows up as a mismatch.
  always @(posedge clk) begin
    coef_data <= coef_rd ? banks[cfg.bank_sel][coef_addr] : coef_t'(18'h2aaaa);
  end

  // Cycle count and watchdog
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    end
  end

  // Expected duty updates, checked at the negative edge
  typedef struct {
    int due;
    bit compare;
    int ref_q16;
    int exact;
  } expect_t;

  expect_t expected[$];
  int errors = 0;
  int outputs = 0;
  int within_one = 0;
  longint worst_q16 = 0;
  int last_duty = 0;
  int samples_sent = 0;
  int avp_offset = 0;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (duty_s6.valid) begin
        last_duty = int'(duty_s6.duty);
        if (expected.size() == 0) begin
          fail($sformatf("unexpected duty update %0d", duty_s6.duty));
        end else begin
          expect_t item;
          item = expected.pop_front();
          if (item.due != cycle) begin
            fail($sformatf("duty update due in cycle %0d came in cycle %0d", item.due, cycle));
          end
          if (item.compare) begin
            longint diff;
            diff = longint'(duty_s6.duty) * Q16 - longint'(item.ref_q16);
            if (diff < 0) diff = -diff;
            outputs++;
            if (diff <= Q16) within_one++;
            if (diff > worst_q16) worst_q16 = diff;
          end else if (item.exact >= 0 && item.exact != int'(duty_s6.duty)) begin
            fail($sformatf("duty %0d, expected %0d", duty_s6.duty, item.exact));
          end
        end
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf("duty update due in cycle %0d is missing", expected[0].due));
        void'(expected.pop_front());
      end
    end
  end

  // Stimulus, always applied after the negative edge
  task automatic idle_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_sample(input int value, input bit expect_duty, input int ref_q16 = 0,
                             input bit compare = 1'b0, input int exact = -1);
    adc_valid = 1'b1;
    adc_error = adc_err_t'(value);
    samples_sent++;
    if (expect_duty) begin
      expected.push_back('{due: cycle + OUT_LATENCY, compare: compare, ref_q16: ref_q16,
                         exact: exact});
    end
    @(negedge clk);
    adc_valid = 1'b0;
  endtask

  task automatic preload(input int duty);
    seq_preload = '{valid: 1'b1, duty: duty_t'(duty)};
    expected.push_back('{due: cycle + PRELOAD_LATENCY, compare: 1'b0, ref_q16: 0, exact: duty});
    @(negedge clk);
    seq_preload = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_error = '0;
    cfg = '0;
    cfg.spike_thr = 9'd511;
    cfg.spike_max = 4'd0;
    cfg.settle_samples = 4'd3;
    cfg.duty_min = 12'd0;
    cfg.duty_max = 12'd1536;
    seq_ctrl = '0;
    trans_ctrl = '0;
    pm_hold = 1'b0;
    seq_preload = '0;
    trans_preload = '0;
    pm_preload = '0;
    feed_forward = '0;
    itotal = '0;
    period_tick = 1'b0;
    xs_ctrl = '0;
    xs_mirror = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic drain();
    idle_cycles(SAMPLE_CYCLES);
    if (expected.size() != 0) begin
      fail($sformatf("%0d duty updates never came", expected.size()));
      expected.delete();
    end
  endtask

  function automatic string source_dir();
    string file;
    file = `__FILE__;
    for (int i = file.len() - 1; i >= 0; i--) begin
      if (file[i] == "/") return file.substr(0, i - 1);
    end
    return ".";
  endfunction

  // Open-loop vectors against the lfilter reference
  task automatic test_open_loop(input int bank);
    string path;
    string line;
    int fd;
    int vectors;
    int start;
    int index;
    int length;
    int value;
    int ref_q16;
    real share;
    real worst;

    // The vectors are found next to this file, wherever the simulator runs
    if (!$value$plusargs("vectors=%s", path)) begin
      path = $sformatf("%s/../../tests/cases/vloop_open_loop_bank%0d.txt", source_dir(), bank);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end
    cfg.bank_sel = bank[0];
    vectors = 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "V %d %d %d", index, start, length) != 3) begin
        $fatal(1, "TEST FAILED: bad vector header: %s", line);
      end
      preload(start);
      idle_cycles(4);
      for (int n = 0; n < length; n++) begin
        if ($fgets(line, fd) == 0 || $sscanf(line, "%d %d", value, ref_q16) != 2) begin
          $fatal(1, "TEST FAILED: vector %0d ends early", index);
        end
        send_sample(value + avp_offset, 1'b1, ref_q16, 1'b1);
        idle_cycles(SAMPLE_CYCLES - 1);
      end
      drain();
      vectors++;
    end
    $fclose(fd);

    share = (outputs == 0) ? 0.0 : 100.0 * real'(within_one) / real'(outputs);
    worst = real'(worst_q16) / real'(Q16);
    $display(
        "bank %0d: %0d vectors, %0d samples, %0d within 1 duty LSB (%.3f %%), worst %.3f duty LSB",
        bank, vectors, outputs, within_one, share, worst);
    if (outputs < 100000) fail($sformatf("only %0d samples compared", outputs));
    if (share < 99.9) fail("fewer than 99.9 % of the samples within 1 duty LSB");
    if (worst_q16 > 2 * Q16) fail("a sample more than 2 duty LSB off");
  endtask

  // Sample spacing, hold and the 6-cycle output
  task automatic test_latency();
    preload(768);
    idle_cycles(4);
    for (int n = 0; n < 8; n++) begin
      send_sample(n - 4, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end

    // A sample 11 cycles after the last one still runs, one 10 cycles after is skipped
    send_sample(2, 1'b1);
    idle_cycles(10);
    send_sample(3, 1'b1);
    idle_cycles(9);
    fork
      begin
        send_sample(4, 1'b0);
      end
      begin
        repeat (ERR_LATENCY) @(negedge clk);
        if (!err_s2.valid || err_s2.err != 9'sd4) fail("skipped sample missing on err_s2");
      end
    join
    idle_cycles(SAMPLE_CYCLES);

    // A hold in cycle 4 drops the sample's duty update
    fork
      send_sample(5, 1'b0);
      begin
        repeat (3) @(negedge clk);
        trans_ctrl.hold = 1'b1;
        @(negedge clk);
        trans_ctrl.hold = 1'b0;
      end
    join
    idle_cycles(SAMPLE_CYCLES);
    send_sample(0, 1'b1);
    drain();
  endtask

  // Long drives into both clamps and back out
  task automatic drive(input int value, input int count, input int clamp, output int first,
                       output int left);
    first = -1;
    left  = 0;
    for (int n = 0; n < count; n++) begin
      send_sample(value, 1'b1);
      idle_cycles(OUT_LATENCY - 1);
      if (first < 0 && last_duty == clamp) first = n;
      if (first >= 0 && last_duty != clamp) left++;
      idle_cycles(SAMPLE_CYCLES - OUT_LATENCY);
    end
  endtask

  task automatic recover(input int value, input int clamp, output int samples);
    samples = -1;
    for (int n = 0; n < 20; n++) begin
      send_sample(value, 1'b1);
      idle_cycles(OUT_LATENCY - 1);
      if (samples < 0 && last_duty != clamp) samples = n + 1;
      idle_cycles(SAMPLE_CYCLES - OUT_LATENCY);
    end
  endtask

  task automatic test_clamp();
    int first;
    int left;
    int back;

    preload(768);
    idle_cycles(4);

    drive(255, 3000, 1536, first, left);
    $display("high drive: clamped after %0d samples, %0d later samples off the clamp", first, left);
    if (first < 0 || left != 0) fail("the output did not stay on duty_max");
    recover(-3, 1536, back);
    $display("leaves duty_max %0d samples after the error turns to -3", back);
    if (back < 0 || back > 3) fail("the output did not leave duty_max within 3 samples");

    drive(-256, 3000, 0, first, left);
    $display("low drive: clamped after %0d samples, %0d later samples off the clamp", first, left);
    if (first < 0 || left != 0) fail("the output did not stay on duty_min");
    recover(3, 0, back);
    $display("leaves duty_min %0d samples after the error turns to +3", back);
    if (back < 0 || back > 3) fail("the output did not leave duty_min within 3 samples");

    $display("saturation count %0d", status.sat_count);
    if (status.sat_count == 0) fail("the full-scale drives never saturated an adder");
    drain();
  endtask

  // Reference step, settle discard, seed and spike replacement
  task automatic expect_err(input int value, input bit valid, input bit seed, input int err,
                            input bit duty);
    fork
      send_sample(value, duty);
      begin
        repeat (ERR_LATENCY) @(negedge clk);
        if (err_s2.valid !== valid) begin
          fail($sformatf("sample %0d: err_s2.valid %0b, expected %0b", value, err_s2.valid, valid));
        end else if (valid && (err_s2.seed !== seed || int'(err_s2.err) != err)) begin
          fail($sformatf(
               "sample %0d: err_s2 %0d seed %0b, expected %0d seed %0b",
               value,
               err_s2.err,
               err_s2.seed,
               err,
               seed
               ));
        end
      end
    join
    idle_cycles(SAMPLE_CYCLES - 1);
  endtask

  task automatic test_reseed();
    cfg.spike_thr = 9'd60;
    cfg.spike_max = 4'd2;
    cfg.settle_samples = 4'd3;
    preload(768);
    idle_cycles(4);
    expect_err(0, 1'b1, 1'b0, 0, 1'b1);
    expect_err(250, 1'b1, 1'b0, 0, 1'b1);

    // Step: three discarded samples, then a seed with no spike test
    seq_ctrl.ref_step = 1'b1;
    @(negedge clk);
    seq_ctrl.ref_step = 1'b0;
    expect_err(-200, 1'b0, 1'b0, 0, 1'b0);
    expect_err(-201, 1'b0, 1'b0, 0, 1'b0);
    expect_err(-202, 1'b0, 1'b0, 0, 1'b0);
    expect_err(200, 1'b1, 1'b1, 200, 1'b1);
    expect_err(201, 1'b1, 1'b0, 201, 1'b1);

    // Spikes replaced twice, then the new level is accepted
    expect_err(-100, 1'b1, 1'b0, 201, 1'b1);
    expect_err(-100, 1'b1, 1'b0, 201, 1'b1);
    expect_err(-100, 1'b1, 1'b0, -100, 1'b1);
    expect_err(-90, 1'b1, 1'b0, -90, 1'b1);

    // A step in the cycle of a registered sample discards it and is not counted
    fork
      send_sample(50, 1'b0);
      begin
        @(negedge clk);
        seq_ctrl.ref_step = 1'b1;
        @(negedge clk);
        seq_ctrl.ref_step = 1'b0;
        if (err_s2.valid) fail("sample under a reference step was not discarded");
      end
    join
    idle_cycles(SAMPLE_CYCLES - 2);
    expect_err(51, 1'b0, 1'b0, 0, 1'b0);
    expect_err(52, 1'b0, 1'b0, 0, 1'b0);
    expect_err(53, 1'b0, 1'b0, 0, 1'b0);
    expect_err(-250, 1'b1, 1'b1, -250, 1'b1);
    drain();
  endtask

  // With no settle samples, a sample converted before the step still never seeds the filter
  task automatic step_reference();
    seq_ctrl.ref_step = 1'b1;
    @(negedge clk);
    seq_ctrl.ref_step = 1'b0;
  endtask

  task automatic test_reseed_stale();
    cfg.spike_thr = 9'd60;
    cfg.spike_max = 4'd2;
    cfg.settle_samples = 4'd0;
    preload(768);
    idle_cycles(4);
    expect_err(0, 1'b1, 1'b0, 0, 1'b1);

    // Delivered 1 and 15 cycles after the step: converted against the old reference
    foreach (STALE_GAPS[i]) begin
      step_reference();
      idle_cycles(STALE_GAPS[i] - 1);
      expect_err(-200, 1'b0, 1'b0, 0, 1'b0);
      expect_err(100 + i, 1'b1, 1'b1, 100 + i, 1'b1);
      expect_err(101 + i, 1'b1, 1'b0, 101 + i, 1'b1);
    end

    // Delivered 16 cycles after the step: converted against the new one
    step_reference();
    idle_cycles(15);
    expect_err(-150, 1'b1, 1'b1, -150, 1'b1);

    // A step in the cycle of a registered sample, and the next sample 15 cycles later
    fork
      send_sample(50, 1'b0);
      begin
        @(negedge clk);
        step_reference();
        if (err_s2.valid) fail("sample under a reference step was not discarded");
      end
    join
    idle_cycles(SAMPLE_CYCLES - 2);
    expect_err(51, 1'b0, 1'b0, 0, 1'b0);
    expect_err(-250, 1'b1, 1'b1, -250, 1'b1);
    drain();
  endtask

  // Duty of the first sample after a preload, from the spec's arithmetic on
  // the reset bank words: clamp(rnd(start * 2^10 + sat24(rnd(KD * e, s_d)), 10))
  function automatic int first_duty(input int bank, input int start, input int e);
    longint kd;
    longint product;
    longint shift;
    longint sum;
    longint duty;
    kd = longint'(banks[bank][COEF_KD]);
    shift = longint'(banks[bank][COEF_SHIFT][3:0]);
    product = kd * e;
    if (shift > 0) product = (product + (64'sd1 <<< (shift - 1))) >>> shift;
    if (product > 64'sd8388607) product = 64'sd8388607;
    if (product < -64'sd8388608) product = -64'sd8388608;
    sum  = (longint'(start) <<< 10) + product;
    duty = (sum + 512) >>> 10;
    if (duty > int'(cfg.duty_max)) duty = int'(cfg.duty_max);
    if (duty < int'(cfg.duty_min)) duty = int'(cfg.duty_min);
    return int'(duty);
  endfunction

  task automatic tick();
    period_tick = 1'b1;
    @(negedge clk);
    period_tick = 1'b0;
  endtask

  task automatic first_sample(input int err, input int e);
    preload(768);
    idle_cycles(4);
    send_sample(err, 1'b1, 0, 1'b0, first_duty(int'(cfg.bank_sel), 768, e));
    idle_cycles(SAMPLE_CYCLES);
  endtask

  // AVP correction, its timing and its drop under the phase manager's hold
  task automatic test_avp();
    first_sample(10, 10);

    // Gain 0.5 ADC LSB per 50 mA at 5 A gives a correction of 50 LSB
    cfg.avp_en = 1'b1;
    cfg.avp_gain = 18'h08000;
    itotal = 13'sd100;
    first_sample(10, 10);
    tick();
    idle_cycles(8);
    first_sample(10, -40);
    cfg.avp_en = 1'b0;
    first_sample(10, 10);
    cfg.avp_en = 1'b1;

    // A sample whose cycle 2 is the update cycle still sees the old correction
    itotal = 13'sd200;
    preload(768);
    idle_cycles(4);
    tick();
    send_sample(10, 1'b1, 0, 1'b0, first_duty(0, 768, -40));
    idle_cycles(SAMPLE_CYCLES);
    first_sample(10, -90);

    // One cycle later it sees the new one
    itotal = 13'sd60;
    preload(768);
    idle_cycles(4);
    tick();
    @(negedge clk);
    send_sample(10, 1'b1, 0, 1'b0, first_duty(0, 768, -20));
    idle_cycles(SAMPLE_CYCLES);

    // A product that would fall on multiplier B's busy cycle moves one cycle on
    itotal = -13'sd40;
    preload(768);
    idle_cycles(4);
    send_sample(10, 1'b1, 0, 1'b0, first_duty(0, 768, -20));
    idle_cycles(4);
    tick();
    idle_cycles(SAMPLE_CYCLES);
    first_sample(10, 30);

    // Rounding half up of the correction: -2.5 LSB gives -2
    itotal = -13'sd5;
    tick();
    idle_cycles(8);
    first_sample(10, 12);

    // The phase manager's hold drops the request
    itotal  = 13'sd40;
    pm_hold = 1'b1;
    tick();
    idle_cycles(8);
    pm_hold = 1'b0;
    first_sample(10, 12);
    tick();
    idle_cycles(8);
    first_sample(10, -10);

    // Bank 1 between two samples
    cfg.avp_en   = 1'b0;
    cfg.bank_sel = 1'b1;
    first_sample(-7, -7);
    first_sample(25, 25);
    cfg.bank_sel = 1'b0;
    first_sample(25, 25);
    drain();
  endtask

  // Open-loop vectors under a constant AVP correction, with period ticks
  task automatic test_avp_open_loop(input int bank);
    bit ticking;

    // Gain 0.5 ADC LSB per 50 mA at 5 A: P = 16384 * 100 and rnd(P, 15) = 50,
    // so every sample is raised by 50 and e[n] is the vector's own error
    cfg.avp_en = 1'b1;
    cfg.avp_gain = 18'h08000;
    itotal = 13'sd100;
    tick();
    idle_cycles(8);
    avp_offset = 50;

    ticking = 1'b1;
    fork
      begin
        while (ticking) begin
          idle_cycles(TICK_SPACING - 1);
          tick();
        end
      end
      begin
        test_open_loop(bank);
        ticking = 1'b0;
      end
    join
  endtask

  // Saturation count from reset through full-scale drives into both clamps
  task automatic test_sat_count();
    bit watching;
    int first;
    int left;

    if (status.sat_count != 0) fail($sformatf("sat_count %0d after reset", status.sat_count));
    watching = 1'b1;
    fork
      begin
        int previous;
        int count;
        previous = 0;
        while (watching) begin
          @(negedge clk);
          count = int'(status.sat_count);
          if (count < previous || count > previous + 1 || count > samples_sent) begin
            fail($sformatf("sat_count went from %0d to %0d after %0d samples", previous, count,
                           samples_sent));
            break;
          end
          previous = count;
        end
      end
      begin
        preload(768);
        idle_cycles(4);
        drive(255, 300, 1536, first, left);
        drive(-256, 300, 0, first, left);
        drain();
        watching = 1'b0;
      end
    join
    $display("saturation count %0d after %0d samples", status.sat_count, samples_sent);
    if (status.sat_count == 0) fail("the full-scale drives never saturated an adder");
  endtask

  // Feed-forward steps between zero-error samples move the duty by exactly their
  // sum, rising and falling, also when sent during a hold
  task automatic feed_forward_run(input int start, input int step, input int count);
    int sent = 0;
    int expected_x0;
    preload(start);
    idle_cycles(4);
    while (sent < count) begin
      fork
        send_sample(0, 1'b1);
        begin
          repeat (3) @(negedge clk);
          feed_forward = '{valid: 1'b1, step: REF_FF_W'(step)};
          @(negedge clk);
          feed_forward = '0;
        end
      join
      sent++;
      idle_cycles(SAMPLE_CYCLES - 5);
    end
    pm_hold = 1'b1;
    repeat (5) begin
      feed_forward = '{valid: 1'b1, step: REF_FF_W'(step)};
      @(negedge clk);
      feed_forward = '0;
      idle_cycles(7);
    end
    pm_hold = 1'b0;
    idle_cycles(4);
    send_sample(0, 1'b1);
    idle_cycles(SAMPLE_CYCLES);
    expected_x0 = start * 1024 + (count + 5) * step;
    send_sample(0, 1'b1, 0, 1'b0, (expected_x0 + 512) >>> 10);
    idle_cycles(SAMPLE_CYCLES);
  endtask

  task automatic test_feed_forward();
    feed_forward_run(400, 629, 120);
    feed_forward_run(900, -629, 120);
    feed_forward_run(600, 1024, 37);
  endtask

  // Catch-up hold after a start in CCM. The integrator stays put while the
  // error after the ramp keeps reaching new lows, moves once a sample is at
  // the reference, and after a second start is let go once four hold times
  // in a row bring no new low.
  task automatic test_catch_up();
    tk_vloop_pkg::acc_t x0_start;

    // Error falling by one LSB every eight samples (128 cycles)
    seq_ctrl.run = 1'b1;
    seq_ctrl.hold = 1'b1;
    preload(400);
    seq_ctrl.hold = 1'b0;
    idle_cycles(4);
    x0_start = dut.u_comp.x0_q;
    for (int n = 0; n < 96; n++) begin
      send_sample(20 - n / 8, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
    if (dut.u_comp.x0_q != x0_start) fail("integrator moved while the error kept falling");

    // A sample at the reference ends the hold, and M runs out within 256 cycles
    send_sample(0, 1'b1);
    idle_cycles(SAMPLE_CYCLES - 1);
    for (int n = 0; n < 20; n++) begin
      send_sample(10, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
    if (dut.u_comp.x0_q == x0_start) fail("integrator still held after a sample at the reference");

    // Second start, constant error: held through three hold times, free after five
    seq_ctrl.hold = 1'b1;
    preload(400);
    seq_ctrl.hold = 1'b0;
    idle_cycles(4);
    x0_start = dut.u_comp.x0_q;
    for (int n = 0; n < 60; n++) begin
      send_sample(10, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
    if (dut.u_comp.x0_q != x0_start) fail("integrator moved within four hold times of a start");
    for (int n = 0; n < 40; n++) begin
      send_sample(10, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
    if (dut.u_comp.x0_q == x0_start) fail("integrator still held after four hold times without a new low");

    // A low run clears the hold
    seq_ctrl.hold = 1'b1;
    preload(400);
    seq_ctrl.hold = 1'b0;
    idle_cycles(4);
    seq_ctrl.run = 1'b0;
    @(negedge clk);
    seq_ctrl.run = 1'b1;
    x0_start = dut.u_comp.x0_q;
    for (int n = 0; n < 20; n++) begin
      send_sample(10, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
    if (dut.u_comp.x0_q == x0_start) fail("integrator still held after run fell");
    seq_ctrl = '0;
  endtask

  // Hold in each cycle of a sample, gating under the phase manager's hold, preloads
  task automatic test_hold();
    int gate_cycles;

    preload(768);
    idle_cycles(4);
    for (int k = 1; k <= 11; k++) begin
      fork
        send_sample(7, k > 5);
        begin
          repeat (k) @(negedge clk);
          trans_ctrl.hold = 1'b1;
          @(negedge clk);
          trans_ctrl.hold = 1'b0;
        end
      join
      idle_cycles(SAMPLE_CYCLES);
    end

    // A long hold: samples on err_s2, no duty, clock gate off
    pm_hold = 1'b1;
    gate_cycles = 0;
    for (int n = 0; n < 8; n++) begin
      send_sample(-9, 1'b0);
      repeat (SAMPLE_CYCLES - 1) begin
        @(negedge clk);
        if (gate_en) gate_cycles++;
      end
    end
    $display("clock gate enabled in %0d of %0d cycles under the phase manager's hold", gate_cycles,
             8 * (SAMPLE_CYCLES - 1));
    if (gate_cycles != 0) fail("clock gate enabled under the phase manager's hold");

    // Preload under hold, sequencer before phase manager, transient before phase manager
    seq_preload = '{valid: 1'b1, duty: 12'd400};
    pm_preload  = '{valid: 1'b1, duty: 12'd900};
    expected.push_back('{due: cycle + PRELOAD_LATENCY, compare: 1'b0, ref_q16: 0, exact: 400});
    @(negedge clk);
    seq_preload   = '0;
    trans_preload = '{valid: 1'b1, duty: 12'd2000};
    expected.push_back('{due: cycle + PRELOAD_LATENCY, compare: 1'b0, ref_q16: 0, exact: 1536});
    @(negedge clk);
    trans_preload = '0;
    pm_preload = '0;
    idle_cycles(4);
    pm_hold = 1'b0;
    idle_cycles(SAMPLE_CYCLES);
    if (!status.clamp_hi || status.duty != 12'd1536)
      fail("status does not show the clamped preload");

    // After the last preload the next duty is the preload plus d*e, here with e = 0
    send_sample(0, 1'b1, 0, 1'b0, 1536);
    idle_cycles(SAMPLE_CYCLES);
    cfg.duty_max = 12'd4000;
    send_sample(0, 1'b1, 0, 1'b0, 2000);
    drain();
  endtask

  // Standby hold and mirror loads at every step of a sample, then the first
  // duty after the standby ends from the loaded states
  function automatic longint sat24(input longint value);
    if (value > 64'sd8388607) return 64'sd8388607;
    if (value < -64'sd8388608) return -64'sd8388608;
    return value;
  endfunction

  function automatic int state_duty(input int bank, input vloop_xs_state_t state, input int e);
    longint kd;
    longint product;
    longint shift;
    longint sum;
    longint duty;
    kd = longint'(banks[bank][COEF_KD]);
    shift = longint'(banks[bank][COEF_SHIFT][3:0]);
    product = kd * e;
    if (shift > 0) product = (product + (64'sd1 <<< (shift - 1))) >>> shift;
    product = sat24(product);
    sum = sat24(sat24(longint'(state.x0) + longint'(state.x1)) + longint'(state.x2));
    sum = sat24(sum + product);
    duty = (sum + 512) >>> 10;
    if (duty > int'(cfg.duty_max)) duty = int'(cfg.duty_max);
    if (duty < int'(cfg.duty_min)) duty = int'(cfg.duty_min);
    return int'(duty);
  endfunction

  function automatic vloop_xs_state_t random_state();
    vloop_xs_state_t state;
    state.x0 = ACC_W'($urandom_range(900 * 1024, 100 * 1024));
    state.x1 = ACC_W'(int'($urandom_range(40000, 0)) - 20000);
    state.x2 = ACC_W'(int'($urandom_range(40000, 0)) - 20000);
    state.bank = 1'b0;
    return state;
  endfunction

  task automatic check_states(input vloop_xs_state_t want, input string where);
    if (xs_state.x0 != want.x0 || xs_state.x1 != want.x1 || xs_state.x2 != want.x2) begin
      fail($sformatf("%s: states %0d %0d %0d, expected %0d %0d %0d", where, xs_state.x0,
                     xs_state.x1, xs_state.x2, want.x0, want.x1, want.x2));
    end
  endtask

  task automatic adopt(input vloop_xs_state_t state);
    xs_mirror.vloop = state;
    xs_ctrl.adopt = 1'b1;
    @(negedge clk);
    xs_ctrl.adopt = 1'b0;
  endtask

  task automatic test_xs_mirror();
    vloop_xs_state_t held;
    vloop_xs_state_t loaded;
    int filtered;

    void'($urandom(7));
    preload(768);
    idle_cycles(4);
    send_sample(12, 1'b1, 0, 1'b0, first_duty(0, 768, 12));
    idle_cycles(SAMPLE_CYCLES);

    // Standby: samples are still filtered, but no duty and no state moves
    xs_ctrl.standby = 1'b1;
    held = xs_state;
    filtered = 0;
    for (int n = 0; n < 6; n++) begin
      send_sample(20 * n - 50, 1'b0);
      repeat (SAMPLE_CYCLES - 1) begin
        @(negedge clk);
        if (err_s2.valid) filtered++;
        check_states(held, "standby hold");
      end
    end
    if (filtered != 6) fail($sformatf("%0d of 6 samples filtered in standby", filtered));

    // An adoption in every cycle of a sample loads the states two cycles later
    for (int k = 0; k < SAMPLE_CYCLES; k++) begin
      loaded = random_state();
      fork
        send_sample(30, 1'b0);
        begin
          repeat (k) @(negedge clk);
          adopt(loaded);
          check_states(held, "cycle after the adoption");
          @(negedge clk);
          check_states(loaded, $sformatf("adoption %0d cycles into a sample", k));
          held = loaded;
        end
      join
      repeat (SAMPLE_CYCLES + 4) begin
        @(negedge clk);
        check_states(held, "after the load");
      end
    end

    // An adoption outside standby loads nothing
    xs_ctrl.standby = 1'b0;
    preload(500);
    idle_cycles(4);
    held = xs_state;
    adopt(random_state());
    idle_cycles(4);
    check_states(held, "adoption outside standby");

    // The first sample after the standby starts from the loaded states
    for (int e = -40; e <= 40; e += 20) begin
      xs_ctrl.standby = 1'b1;
      idle_cycles(3);
      loaded = random_state();
      adopt(loaded);
      idle_cycles(3);
      check_states(loaded, "load before the standby ends");
      xs_ctrl.standby = 1'b0;
      @(negedge clk);
      send_sample(e, 1'b1, 0, 1'b0, state_duty(0, loaded, e));
      idle_cycles(SAMPLE_CYCLES);
    end
    drain();
  endtask

  // x0 marks at the owner's frames and the load that brings a snapshot up to date
  function automatic longint integrator_step(input int bank, input int e);
    longint product;
    longint shift;
    product = longint'(banks[bank][COEF_KI]) * e;
    shift = longint'(banks[bank][COEF_SHIFT][7:4]);
    if (shift > 0) product = (product + (64'sd1 <<< (shift - 1))) >>> shift;
    return sat24(product);
  endfunction

  task automatic owner_frame(input bit set_start);
    xs_ctrl.peer_frame = 1'b1;
    xs_ctrl.set_start = set_start;
    @(negedge clk);
    xs_ctrl.peer_frame = 1'b0;
    xs_ctrl.set_start = 1'b0;
  endtask

  // Tracked samples with a constant error, each moving x0 by one step
  task automatic tracked_samples(input int count, input int e);
    repeat (count) begin
      send_sample(e, 1'b1);
      idle_cycles(SAMPLE_CYCLES - 1);
    end
  endtask

  function automatic vloop_xs_state_t mirrored(input longint x0);
    vloop_xs_state_t state;
    state.x0 = ACC_W'(x0);
    state.x1 = ACC_W'(int'($urandom_range(4000, 0)) - 2000);
    state.x2 = ACC_W'(int'($urandom_range(4000, 0)) - 2000);
    state.bank = 1'b0;
    return state;
  endfunction

  // A tracking standby keeps its own x1 and x2
  task automatic check_load(input vloop_xs_state_t image, input longint want_x0, input string where);
    vloop_xs_state_t want;
    vloop_xs_state_t previous;
    bit tracking;
    tracking = xs_ctrl.standby && xs_mirror.set_valid && (xs_mirror.seq.state == SEQ_REGULATE) &&
        !xs_mirror.pm.skip;
    previous = xs_state;
    adopt(image);
    @(negedge clk);
    want = image;
    want.x0 = ACC_W'(sat24(want_x0));
    if (tracking) begin
      want.x1 = previous.x1;
      want.x2 = previous.x2;
    end
    check_states(want, where);
  endtask

  task automatic test_xs_mark();
    localparam int E = 10;
    localparam longint START = 64'sd768 <<< 10;
    longint inc;
    longint x0;
    longint mark;
    vloop_xs_state_t image;

    void'($urandom(11));
    inc = integrator_step(0, E);
    preload(768);
    idle_cycles(4);

    // A tracking standby: its samples move x0 by one step each
    xs_mirror.set_valid = 1'b1;
    xs_mirror.seq.state = SEQ_REGULATE;
    xs_mirror.pm.skip = 1'b0;
    xs_ctrl.standby = 1'b1;
    tracked_samples(3, E);
    x0 = START + 3 * inc;
    if (longint'(xs_state.x0) != x0) fail($sformatf("tracked x0 %0d, expected %0d", xs_state.x0, x0));

    // The frame before part 0 gives the set mark, and the load adds the movement since
    owner_frame(1'b0);
    mark = x0;
    tracked_samples(2, E);
    owner_frame(1'b1);
    tracked_samples(4, E);
    x0 = START + 9 * inc;
    image = mirrored(START + 100 * 1024);
    check_load(image, longint'(image.x0) + x0 - mark, "load with a set mark");
    x0 = longint'(image.x0) + x0 - mark;

    // The load clears the set mark, so a second load takes the image as it is
    image = mirrored(START - 50 * 1024);
    check_load(image, longint'(image.x0), "second load without a new part 0");
    x0 = longint'(image.x0);

    // The load also moved the frame mark to the loaded x0
    owner_frame(1'b0);
    mark = x0;
    image = mirrored(START + 20 * 1024);
    check_load(image, longint'(image.x0), "set mark cleared by the load");
    x0 = longint'(image.x0);
    mark = x0;
    tracked_samples(2, E);
    owner_frame(1'b1);
    tracked_samples(1, E);
    x0 = x0 + 3 * inc;
    image = mirrored(START + 40 * 1024);
    check_load(image, longint'(image.x0) + 3 * inc, "frame mark taken at the load");
    x0 = longint'(image.x0) + 3 * inc;

    // A frame mark taken in cycle k of a sample sees the commit at the end of cycle 10
    for (int k = 0; k < SAMPLE_CYCLES; k++) begin
      longint x0_start;
      x0_start = longint'(xs_state.x0);
      fork
        send_sample(E, 1'b1);
        begin
          repeat (k) @(negedge clk);
          owner_frame(1'b0);
        end
      join
      idle_cycles(SAMPLE_CYCLES);
      owner_frame(1'b1);
      image = mirrored(START + longint'(k) * 1024);
      mark = (k + 1 <= 10) ? x0_start : x0_start + inc;
      check_load(image, longint'(image.x0) + x0_start + inc - mark,
                 $sformatf("frame mark %0d cycles into a sample", k));
    end

    // A preload clears both marks
    owner_frame(1'b0);
    owner_frame(1'b1);
    tracked_samples(1, E);
    preload(700);
    idle_cycles(4);
    owner_frame(1'b1);
    image = mirrored(START);
    check_load(image, longint'(image.x0), "load after a preload");

    // Leaving standby clears both marks, and no mark is taken outside standby
    owner_frame(1'b0);
    owner_frame(1'b0);
    tracked_samples(1, E);
    xs_ctrl.standby = 1'b0;
    @(negedge clk);
    owner_frame(1'b0);
    owner_frame(1'b1);
    xs_ctrl.standby = 1'b1;
    @(negedge clk);
    owner_frame(1'b1);
    tracked_samples(1, E);
    image = mirrored(START + 10 * 1024);
    check_load(image, longint'(image.x0), "load after leaving standby");

    // The corrected x0 saturates
    owner_frame(1'b0);
    tracked_samples(2, E);
    owner_frame(1'b1);
    tracked_samples(3, E);
    image = mirrored(64'sd8388607 - 100);
    check_load(image, 64'sd8388607 - 100 + 5 * inc, "saturated load");
    xs_ctrl.standby = 1'b0;
    xs_mirror = '0;
    preload(768);
    idle_cycles(4);
    drain();
  endtask

  initial begin
    string test;
    int bank;

    if (!$value$plusargs("test=%s", test)) test = "open_loop";
    if (!$value$plusargs("bank=%d", bank)) bank = 0;
    reset_dut();
    case (test)
      "open_loop": test_open_loop(bank);
      "latency": test_latency();
      "clamp": test_clamp();
      "reseed": test_reseed();
      "reseed_stale": test_reseed_stale();
      "hold": test_hold();
      "avp": test_avp();
      "avp_open_loop": test_avp_open_loop(bank);
      "sat_count": test_sat_count();
      "xs_mirror": test_xs_mirror();
      "xs_mark": test_xs_mark();
      "feed_forward": test_feed_forward();
      "catch_up": test_catch_up();
      default: $fatal(1, "TEST FAILED: unknown test %s", test);
    endcase
    drain();
    if (tmr_err) fail("voted register disagreement");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end

endmodule
