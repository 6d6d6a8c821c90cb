// Test scenarios of the DPWM unit testbench, included in tk_dpwm_tb

  logic [63:0] upset_word;

  // Single-bit upset in one copy of a voted register, between two edges
  `define TB_UPSET(path) \
      begin \
        upset_word = 64'(path) ^ (64'd1 << (rng.next() % $bits(path))); \
        force path = upset_word[$bits(path)-1:0]; \
        #1 release path; \
        @(negedge clk); \
      end

  task automatic wait_rise(int ch);
    logic last;
    last = stage_pwm[ch];
    forever begin
      @(negedge clk);
      if (stage_pwm[ch] && !last) break;
      last = stage_pwm[ch];
    end
  endtask

  function automatic int first_rise_after(int ch, longint from_cycle);
    foreach (monitor[ch].pulses[i]) begin
      if (monitor[ch].pulses[i].rise >= from_cycle) return i;
    end
    return -1;
  endfunction

  function automatic void set_checks(int level);
    for (int ch = 0; ch < NUM_CH; ch++) check_level[ch] = level;
  endfunction

  // Widths, dither average and dead time under constant duty
  task automatic width_run(int period, int dead, int min_on, int min_off, bit dither, int duty,
                           int trim_step, int trim_first);
    int start_index[NUM_CH];
    reset_dut();
    set_config(period, dead, min_on, min_off, dither);
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(trim_first + ch * trim_step);
    run_with('1);
    set_checks(CHECK_EXACT);
    loop_duty = duty;
    loop_auto = 1;
    wait_cycles(6 * period);
    for (int ch = 0; ch < NUM_CH; ch++) start_index[ch] = monitor[ch].pulses.size();
    wait_cycles(36 * period);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      int d;
      int windows;
      real mean;
      real expected;
      longint total;
      d = model_duty[ch];
      expected = real'(spec_limit(d >> 4));
      if ((d >> 4) >= spec_min_on && (d >> 4) < spec_on_max()) begin
        expected = real'(d) / 16.0;
        if (!dither) expected = real'(d >> 4);
      end
      windows = 0;
      total   = 0;
      for (int i = start_index[ch]; i + 16 <= monitor[ch].pulses.size(); i += 16) begin
        int sum;
        sum = 0;
        for (int j = 0; j < 16; j++) sum += monitor[ch].pulses[i+j].width;
        total += sum;
        windows++;
        if (real'(sum) / 16.0 - expected > 1.0 / 16.0 || expected - real'(sum) / 16.0 > 1.0 / 16.0) begin
          fail($sformatf(
               "ch%0d: mean of 16 pulses %0.4f, expected %0.4f", ch, real'(sum) / 16.0, expected));
        end
      end
      if (windows < 2) fail($sformatf("ch%0d: too few pulses", ch));
      mean = (windows > 0) ? real'(total) / real'(16 * windows) : 0.0;
      $display(
          "period %0d dead %0d min_on %0d min_off %0d dither %0d ch%0d duty 0x%03h: mean high %0.4f counts over %0d periods, expected %0.4f",
          period, dead, min_on, min_off, dither, ch, d, mean, 16 * windows, expected);

      // Dead time is exact in steady state
      for (int i = start_index[ch]; i < monitor[ch].pulses.size() - 1; i++) begin
        if (monitor[ch].pulses[i].lead != dead || monitor[ch].pulses[i].trail != dead) begin
          fail($sformatf(
               "ch%0d pulse %0d: dead time %0d before and %0d after, expected %0d",
               ch,
               i,
               monitor[ch].pulses[i].lead,
               monitor[ch].pulses[i].trail,
               dead
               ));
        end
      end
    end
  endtask

  task automatic test_width();
    int dither;
    if (!$value$plusargs("dither=%d", dither)) dither = 1;
    width_run(192, 2, 4, 4, dither[0], 30 * 16 + 7, 37, -100);
    // Duties under min_on and over the on-time limit
    width_run(150, 5, 10, 12, dither[0], 60 * 16 + 3, -310, 1300);
  endtask

  // Offsets at the pins for every N
  task automatic test_offsets();
    int periods[2];
    periods[0] = 192;
    if (!$value$plusargs("period=%d", periods[1])) periods[1] = 200;
    foreach (periods[i]) begin
      reset_dut();
      set_config(periods[i], 2, 4, 4, 1'b1);
      loop_duty = 22 * 16 + 11;
      loop_auto = 1;
      set_checks(CHECK_EXACT);
      for (int n = 1; n <= NUM_CH; n++) begin
        logic [NUM_CH-1:0] mask;
        longint settled;
        mask = random_mask(n);
        run_with(mask);
        wait_cycles(6 * periods[i]);
        settled = cycle;
        wait_cycles(36 * periods[i]);
        measure_offsets(mask, settled, $sformatf("period %0d", periods[i]));
      end
    end
  endtask

  // Cycles until every switching channel's table entry is within 1/16 count
  // of k * P / N, polled from the cycle in which the new inputs are seen
  int table_worst;

  task automatic time_table(logic [NUM_CH-1:0] mask, int lag = 0);
    int n;
    int settled_after;
    n = $countones(mask);
    settled_after = -1;
    repeat (lag) @(negedge clk);
    for (int t = 0; t < 64 && settled_after < 0; t++) begin
      int position;
      bit ok;
      @(negedge clk);
      position = 0;
      ok = 1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (mask[ch]) begin
          real value;
          real wanted;
          value = real'(u_dut.u_offset.table_q[ch]) / 16.0;
          wanted = real'(position) * real'(spec_period) / real'(n);
          if (value - wanted > 1.0 / 16.0 || wanted - value > 1.0 / 16.0) ok = 0;
          position++;
        end
      end
      if (ok) settled_after = t + 1;
    end
    if (settled_after < 0 || settled_after > 16) begin
      fail($sformatf("offset table not rewritten within 16 cycles (%0d)", settled_after));
    end
    if (settled_after > table_worst) table_worst = settled_after;
  endtask

  // Random changes of N at random phases, every pulse full width
  task automatic test_n_change();
    logic [NUM_CH-1:0] mask;
    longint settled;
    int changes;
    int random_config;
    table_worst = 0;
    reset_dut();
    if (!$value$plusargs("randcfg=%d", random_config)) random_config = 0;
    if (random_config != 0) begin
      set_config(rng.range(96, 255), rng.range(0, 15), rng.range(0, 40), rng.range(0, 40),
                 rng.range(0, 1));
      $display("config: period %0d dead %0d min_on %0d min_off %0d dither %0d", spec_period,
               spec_dead, spec_min_on, spec_min_off, spec_dither);
      loop_low  = 16 + 64;
      loop_high = 4095 - 64;
    end else begin
      set_config(192, 2, 4, 4, 1'b1);
      loop_low  = 12 * 16;
      loop_high = 40 * 16;
    end
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(rng.range(-40, 40));
    loop_random = 1;
    loop_auto = 1;
    mask = random_mask(rng.range(1, NUM_CH));
    run_with(mask);
    set_checks(CHECK_EXACT);
    wait_cycles(4 * 192);
    changes = 0;
    repeat (60) begin
      wait_cycles(rng.range(20, 700));
      mask = random_mask(rng.range(1, NUM_CH));
      run_with(mask);
      time_table(mask, 1);
      changes++;
    end
    loop_random = 0;
    loop_duty   = 25 * 16 + 9;
    wait_cycles(6 * spec_period);
    settled = cycle;
    wait_cycles(36 * spec_period);
    measure_offsets(mask, settled, "after N changes");

    // A change of PERIOD in mid-period
    wait_cycles(rng.range(1, 191));
    set_config(200, spec_dead, spec_min_on, spec_min_off, spec_dither);
    time_table(mask);
    wait_cycles(6 * 200);
    settled = cycle;
    wait_cycles(36 * 200);
    measure_offsets(mask, settled, "after PERIOD change");
    $display("%0d changes of N at random phases, offset table rewritten within %0d cycles",
             changes, table_worst);
  endtask

  // Duty words below one count, where only the dither carry gives a pulse.
  // In 16 period starts with the same word the carry comes exactly f times,
  // whatever the accumulator held before.
  task automatic test_low_duty();
    int windows;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('0 | 1);
    set_checks(CHECK_EXACT);
    loop_auto = 1;
    windows = 0;
    for (int d = 1; d < 16; d++) begin
      longint from_cycle;
      int count;
      loop_duty = d;
      wait_cycles(4 * 192 + rng.range(0, 191));
      do @(negedge clk); while (!period_tick);
      from_cycle = cycle;
      wait_cycles(16 * 192 + 8);
      count = 0;
      foreach (monitor[0].pulses[i]) begin
        if (monitor[0].pulses[i].rise >= from_cycle &&
            monitor[0].pulses[i].rise < from_cycle + 16 * 192) begin
          count++;
        end
      end
      windows++;
      if (count != d) begin
        fail($sformatf("duty 0x%03h: %0d pulses in 16 periods, expected %0d", d, count, d));
      end
    end
    $display("duty words 0x001 to 0x00f: %0d windows of 16 periods, %0d pulses checked", windows,
             checked_pulses[0]);
    if (checked_pulses[0] < 120) fail("too few pulses checked");
  endtask

  // Two phases drop to one with the remaining channel at position 1, whose offset moves by exactly
  // P / 2, and back. Every such change shortens one period to P / 2, so no gap between two turn-ons
  // of channel 1 exceeds P.
  task automatic test_half_step();
    longint since;
    int shortened;
    int changes;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b0);
    loop_auto = 1;
    loop_duty = 26 * 16;
    run_with(2'b11);
    wait_cycles(6 * 192);
    shortened = 0;
    changes = 0;
    repeat (8) begin
      since = cycle;
      wait_cycles(rng.range(1, 191));
      run_with(2'b10);
      wait_cycles(6 * 192);
      wait_cycles(rng.range(1, 191));
      run_with(2'b11);
      wait_cycles(6 * 192);
      changes += 2;
      foreach (monitor[1].pulses[i]) begin
        longint gap;
        if (i == 0 || monitor[1].pulses[i-1].rise < since) continue;
        gap = monitor[1].pulses[i].rise - monitor[1].pulses[i-1].rise;
        if (gap == 96) begin
          shortened++;
        end else if (gap != 192) begin
          fail($sformatf("ch1 turn-ons %0d cycles apart at cycle %0d, expected 192 or 96", gap,
                         monitor[1].pulses[i].rise));
        end
      end
    end
    if (shortened != changes) begin
      fail($sformatf("%0d periods of P / 2 for %0d offset changes of P / 2", shortened, changes));
    end
    $display("%0d offset changes of P / 2, %0d shortened periods", changes, shortened);
  endtask

  // Duty updates at every phase of the channel counter
  task automatic test_duty_phase();
    int phases;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('0 | 1);
    set_checks(CHECK_EXACT);
    duty_s6.duty  = duty_t'(40 * 16 + 5);
    duty_s6.valid = 1'b1;
    @(negedge clk);
    duty_s6.valid = 1'b0;
    wait_rise(0);
    phases = 0;
    for (int j = 0; j < 192; j++) begin
      wait_rise(0);
      wait_cycles(j);
      duty_s6.duty  = duty_t'(rng.range(16 * 16, 60 * 16));
      duty_s6.valid = 1'b1;
      @(negedge clk);
      duty_s6.valid = 1'b0;
      phases++;
    end
    wait_cycles(3 * 192);
    $display("duty updates placed at %0d phases of the channel counter, %0d pulses checked", phases,
             checked_pulses[0]);
    if (checked_pulses[0] < 192) fail("too few pulses checked");
  endtask

  // Join, shed, add, retire, ready loss and ownership loss
  task automatic test_roles();
    int join_ch;
    int spare_ch;
    int index;
    longint mark;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    join_ch  = NUM_CH - 2;
    spare_ch = NUM_CH - 1;
    run_with('1);
    role[join_ch] = ROLE_SPARE;
    role[spare_ch] = ROLE_SPARE;
    bias_en[join_ch] = 1'b0;
    bias_en[spare_ch] = 1'b0;
    ready[join_ch] = 1'b0;
    ready[spare_ch] = 1'b0;
    count_roles();
    loop_duty = 26 * 16 + 9;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(10 * 192);

    // Spare joins with its ready rising mid-period
    role[join_ch] = ROLE_WAKING;
    bias_en[join_ch] = 1'b1;
    wait_cycles(rng.range(100, 400));
    ready[join_ch] = 1'b1;
    wait_cycles(rng.range(1, 191));
    pm_ctrl.join_valid = 1'b1;
    pm_ctrl.join_duty = duty_t'(18 * 16);
    role[join_ch] = ROLE_JOINING;
    count_roles();
    mark = cycle;
    wait_cycles(8 * 192);
    index = first_rise_after(join_ch, mark);
    if (index < 0) begin
      fail("joining channel never switched");
    end else begin
      $display("join: ch%0d first pulse %0d cycles after JOINING, %0d counts wide", join_ch,
               monitor[join_ch].pulses[index].rise - mark, monitor[join_ch].pulses[index].width);
      if (monitor[join_ch].pulses[index].rise - mark > 2 * 192 + 8) fail("join took too long");
    end

    // Ramp ends and the channel becomes ACTIVE
    pm_ctrl.join_duty = duty_t'(40 * 16);
    wait_cycles(2 * 192);
    role[join_ch] = ROLE_ACTIVE;
    pm_ctrl.join_valid = 1'b0;
    count_roles();
    wait_cycles(6 * 192);

    // Shed in the middle of a pulse
    wait_rise(join_ch);
    wait_cycles(3);
    role[join_ch] = ROLE_SHED;
    count_roles();
    mark = cycle;
    wait_cycles(6 * 192);
    if (first_rise_after(join_ch, mark) >= 0) fail("shed channel kept switching");
    $display("shed: last pulse of ch%0d %0d counts wide", join_ch, monitor[join_ch].pulses[$].width);

    // Added back at a random phase
    wait_cycles(rng.range(1, 191));
    role[join_ch] = ROLE_ACTIVE;
    count_roles();
    mark = cycle;
    wait_cycles(6 * 192);
    index = first_rise_after(join_ch, mark);
    if (index < 0) begin
      fail("added channel never switched");
    end else begin
      $display("add: ch%0d first pulse %0d cycles after ACTIVE, %0d counts wide", join_ch,
               monitor[join_ch].pulses[index].rise - mark, monitor[join_ch].pulses[index].width);
    end

    // Retired in the middle of a pulse, cut at once
    wait_rise(1);
    wait_cycles(2);
    role[1] = ROLE_RETIRED;
    bias_en[1] = 1'b0;
    count_roles();
    mark = cycle;
    @(posedge clk);
    #1;
    if (stage_pwm_en[1]) fail("retired channel still driven");
    wait_cycles(6 * 192);
    if (first_rise_after(1, mark) >= 0) fail("retired channel switched again");
    $display("retire: ch1 cut after %0d counts high", monitor[1].pulses[$].width);

    // Ready lost in the middle of a pulse, resumed at a period start
    wait_rise(0);
    wait_cycles(2);
    ready[0] = 1'b0;
    @(posedge clk);
    #1;
    if (stage_pwm_en[0]) fail("channel driven with ready low");
    wait_cycles(rng.range(50, 300));
    ready[0] = 1'b1;
    mark = cycle;
    wait_cycles(6 * 192);
    index = first_rise_after(0, mark);
    if (index < 0) begin
      fail("channel did not resume after ready");
    end else begin
      $display("ready back: ch0 first pulse %0d cycles later, %0d counts wide",
               monitor[0].pulses[index].rise - mark, monitor[0].pulses[index].width);
    end

    // Ownership lost and regained
    set_checks(CHECK_RANGE);
    wait_cycles(rng.range(1, 191));
    own = 1'b0;
    @(posedge clk);
    #1;
    if (stage_pwm_en != '0) fail("driven without ownership");
    wait_cycles(rng.range(20, 100));
    own = 1'b1;
    wait_cycles(6 * 192);
  endtask

  // Random override streams: bounds and the override rules
  bit override_checks;
  int high_run_tb[NUM_CH];
  longint last_block[NUM_CH];
  longint last_global_block;
  longint allon_since;
  longint allowed_since[NUM_CH];
  int allon_checked;
  logic [NUM_CH-1:0] high_prev;
  logic [NUM_CH-1:0] oc_prev;
  logic [NUM_CH-1:0] neg_prev;
  logic blank_prev;
  logic ov_prev;
  logic shutdown_prev;

  always @(posedge clk) begin
    if (rst_n && override_checks) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit high;
        high = stage_pwm_en[ch] && stage_pwm[ch];
        if (shutdown_prev && stage_pwm_en[ch]) fail($sformatf("ch%0d driven after shutdown", ch));
        if (neg_prev[ch] && stage_pwm_en[ch]) fail($sformatf("ch%0d driven after neg_limit", ch));
        if (high && !high_prev[ch] && (blank_prev || oc_prev[ch] || ov_prev)) begin
          fail($sformatf("ch%0d pulse began under blank, oc_fast or ov_hold", ch));
        end
        if (high && high_prev[ch] && (oc_prev[ch] || ov_prev) &&
              high_run_tb[ch] >= spec_min_on && !trans.allon) begin
          fail($sformatf("ch%0d pulse not ended after min_on under oc_fast or ov_hold", ch));
        end
        if (high && high_prev[ch] && ov_prev && high_run_tb[ch] >= spec_min_on) begin
          fail($sformatf("ch%0d high held under ov_hold", ch));
        end

        // All-on reaches every allowed channel after dead time and min_off
        if (!allowed_now(
                ch
            ) || !seq.run ||
                !(role_q[ch] == ROLE_ACTIVE || role_q[ch] == ROLE_JOINING ||
                  role_q[ch] == ROLE_SHED)) begin
          allowed_since[ch] = cycle;
        end
        if (trans.allon && cycle - allon_since > spec_dead + spec_min_off + 3 &&
              cycle - allowed_since[ch] > spec_dead + spec_min_off + 3 &&
              cycle - last_global_block > 3 * spec_period &&
              cycle - last_block[ch] > 3 * spec_period) begin
          allon_checked++;
          if (!high) fail($sformatf("ch%0d not high under all-on", ch));
        end

        high_run_tb[ch] = high ? high_run_tb[ch] + 1 : 0;
        high_prev[ch]   = high;
        if (oc_fast[ch] || neg_limit[ch]) last_block[ch] = cycle;
      end
      if (!trans.allon) allon_since = cycle;
      if (trans.blank || prot.ov_hold || prot.shutdown) last_global_block = cycle;
      oc_prev = oc_fast;
      neg_prev = neg_limit;
      blank_prev = trans.blank;
      ov_prev = prot.ov_hold;
      shutdown_prev = prot.shutdown;
    end else begin
      high_prev = '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        high_run_tb[ch] = 0;
        last_block[ch] = 0;
        allowed_since[ch] = 0;
      end
      last_global_block = 0;
      allon_since = 0;
    end
  end

  task automatic pulse_allon(int cycles);
    trans.allon = 1'b1;
    wait_cycles(cycles);
    trans.allon = 1'b0;
  endtask

  task automatic pulse_blank(int cycles);
    trans.blank = 1'b1;
    wait_cycles(cycles);
    trans.blank = 1'b0;
  endtask

  task automatic pulse_oc(int ch, int cycles);
    oc_fast[ch] = 1'b1;
    wait_cycles(cycles);
    oc_fast[ch] = 1'b0;
  endtask

  task automatic pulse_neg(int ch, int cycles);
    neg_limit[ch] = 1'b1;
    wait_cycles(cycles);
    neg_limit[ch] = 1'b0;
  endtask

  task automatic pulse_ov(int cycles);
    prot.ov_hold = 1'b1;
    wait_cycles(cycles);
    prot.ov_hold = 1'b0;
  endtask

  task automatic pulse_shutdown(int cycles);
    prot.shutdown = 1'b1;
    wait_cycles(cycles);
    prot.shutdown = 1'b0;
  endtask

  task automatic pulse_ready(int ch, int cycles);
    ready[ch] = 1'b0;
    wait_cycles(cycles);
    ready[ch] = 1'b1;
  endtask

  task automatic pulse_own(int cycles);
    own = 1'b0;
    wait_cycles(cycles);
    own = 1'b1;
  endtask

  task automatic test_overrides();
    int events[12];
    int random_config;
    reset_dut();
    if (!$value$plusargs("randcfg=%d", random_config)) random_config = 0;
    if (random_config != 0) begin
      set_config(rng.range(96, 255), rng.range(0, 15), rng.range(0, 63), rng.range(0, 63),
                 rng.range(0, 1));
      $display("config: period %0d dead %0d min_on %0d min_off %0d dither %0d", spec_period,
               spec_dead, spec_min_on, spec_min_off, spec_dither);
    end else begin
      set_config(192, 3, 6, 8, 1'b1);
    end
    loop_low = 0;
    loop_high = (random_config != 0) ? 4095 : 90 * 16;
    loop_random = 1;
    loop_auto = 1;
    run_with(random_mask(rng.range(1, NUM_CH)));
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(rng.range(-64, 64));
    override_checks = 1;
    allon_checked   = 0;
    foreach (events[i]) events[i] = 0;

    fork
      // Current samples every 16 cycles
      forever begin
        wait_cycles(16);
        for (int ch = 0; ch < NUM_CH; ch++) izero[ch] = (rng.range(0, 3) == 0);
      end
      // Skip fire decisions
      forever begin
        wait_cycles(rng.range(40, 200));
        pm_ctrl.skip_fire = rng.range(0, 1);
      end
    join_none

    for (int step = 0; step < 400; step++) begin
      int kind;
      int ch;
      wait_cycles(rng.range(20, 400));
      kind = rng.range(0, 11);
      ch   = rng.range(0, NUM_CH - 1);
      events[kind]++;
      case (kind)
        0:
        fork
          pulse_allon(rng.range(20, 200));
        join_none
        1:
        fork
          pulse_blank(rng.range(20, 200));
        join_none
        2:
        fork
          pulse_oc(ch, rng.range(16, 48));
        join_none
        3:
        fork
          pulse_neg(ch, rng.range(16, 48));
        join_none
        4:
        fork
          pulse_ov(rng.range(50, 300));
        join_none
        5:
        fork
          pulse_shutdown(rng.range(20, 100));
        join_none
        6: begin
          pm_ctrl.skip_mode = !pm_ctrl.skip_mode;
          pm_ctrl.skip_on   = count_t'(rng.range(1, 60));
        end
        7: begin
          logic [NUM_CH-1:0] mask;
          mask = random_mask(rng.range(1, NUM_CH));
          for (int k = 0; k < NUM_CH; k++) begin
            if (mask[k]) begin
              role[k] = (rng.range(0, 3) == 0) ? ROLE_JOINING : ROLE_ACTIVE;
            end else begin
              role[k] = ROLE_SHED;
            end
          end
          pm_ctrl.join_valid = rng.range(0, 1);
          pm_ctrl.join_duty  = duty_t'(rng.range(0, 60 * 16));
          count_roles();
        end
        8:
        fork
          pulse_ready(ch, rng.range(20, 200));
        join_none
        9: seq.run = !seq.run || (rng.range(0, 2) != 0);
        10: seq.diode_emul = !seq.diode_emul;
        11:
        fork
          pulse_own(rng.range(10, 50));
        join_none
        default: ;
      endcase
    end
    wait_cycles(600);
    disable fork;
    override_checks = 0;
    $display(
        "override events: allon %0d blank %0d oc_fast %0d neg_limit %0d ov_hold %0d shutdown %0d skip %0d roles %0d ready %0d run %0d diode %0d ownership %0d",
        events[0], events[1], events[2], events[3], events[4], events[5], events[6], events[7],
        events[8], events[9], events[10], events[11]);
    $display("all-on checked on %0d channel-cycles", allon_checked);
    if (allon_checked == 0) fail("all-on rule never exercised");
  endtask

  // Pulse skipping with one phase: a pulse of skip_on counts exactly in the
  // periods whose start saw skip_fire
  task automatic test_skip();
    int fired;
    int skipped;
    int pulses_seen;
    int diode_cuts;
    longint settled;
    int skip_on;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('0 | 1);
    skip_on = 24;
    pm_ctrl.skip_mode = 1'b1;
    pm_ctrl.skip_on = count_t'(skip_on);
    seq.diode_emul = 1'b1;
    loop_duty = 30 * 16;
    loop_auto = 1;
    wait_cycles(4 * 192);
    settled = cycle;
    diode_cuts = 0;

    fork
      forever begin
        wait_cycles(16);
        izero[0] = (rng.range(0, 2) == 0);
      end
    join_none
    repeat (200) begin
      @(negedge clk);
      while (!period_tick) @(negedge clk);
      wait_cycles(96);
      pm_ctrl.skip_fire = rng.range(0, 1);
    end
    wait_cycles(2 * 192);
    disable fork;

    // Compare every period of channel 0 with the spec
    fired = 0;
    skipped = 0;
    pulses_seen = 0;
    foreach (tick_cycles[k]) begin
      longint t;
      int found;
      t = tick_cycles[k];
      if (t > settled && t < cycle - 2 * 192) begin
        found = -1;
        foreach (monitor[0].pulses[i]) begin
          if (monitor[0].pulses[i].rise > t && monitor[0].pulses[i].rise < t + 192) begin
            if (found >= 0) fail($sformatf("two pulses in the period after tick %0d", t));
            found = i;
          end
        end
        if (tick_fire[k]) begin
          fired++;
          if (found < 0) begin
            fail($sformatf("no skip pulse in the period after tick %0d", t));
          end else begin
            pulses_seen++;
            if (monitor[0].pulses[found].rise != t + spec_dead + 2 ||
                  monitor[0].pulses[found].width != spec_limit(
                    skip_on
                )) begin
              fail($sformatf(
                   "skip pulse at %0d, %0d wide, expected at %0d, %0d wide",
                   monitor[0].pulses[found].rise,
                   monitor[0].pulses[found].width,
                   t + spec_dead + 2,
                   spec_limit(
                       skip_on
                   )
                   ));
            end
          end
        end else begin
          skipped++;
          if (found >= 0) fail($sformatf("pulse in a skipped period after tick %0d", t));
        end
      end
    end
    $display("skip: %0d periods fired, %0d skipped, %0d pulses of %0d counts seen", fired, skipped,
             pulses_seen, spec_limit(skip_on));
    if (fired < 20 || skipped < 20) fail("too few skip periods");
  endtask

  // Diode emulation: after izero during the low side the channel stays
  // tri-stated until its next high interval
  bit diode_watch;
  bit diode_pending;
  bit diode_expect;

  always @(posedge clk) begin
    if (rst_n && diode_watch) begin
      if (stage_pwm_en[0] && stage_pwm[0]) begin
        diode_expect = 0;
      end else if (diode_expect && stage_pwm_en[0]) begin
        fail("low side on after the current reached zero in diode emulation");
      end
      if (diode_pending) diode_expect = 1;
      diode_pending = stage_pwm_en[0] && !stage_pwm[0] && izero[0];
    end else begin
      diode_pending = 0;
      diode_expect  = 0;
    end
  end

  // Single-bit upsets in one copy of the voted registers
  task automatic test_upset_counter();
    int upsets;
    int flagged;
    int target;
    int prior_count;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(rng.range(-40, 40));
    run_with('1);
    loop_duty = 24 * 16 + 5;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(6 * 192);
    upsets  = 0;
    flagged = 0;
    repeat (80) begin
      wait_cycles(rng.range(30, 500));
      prior_count = tmr_err_seen;
      target = rng.range(0, 18);
      case (target)
        0: `TB_UPSET(u_dut.g_chan[0].u_channel.u_state_tmr.copy0_q)
        1: `TB_UPSET(u_dut.g_chan[1].u_channel.u_state_tmr.copy1_q)
        2: `TB_UPSET(u_dut.g_chan[2].u_channel.u_state_tmr.copy2_q)
        3: `TB_UPSET(u_dut.g_chan[3].u_channel.u_state_tmr.copy0_q)
        4: `TB_UPSET(u_dut.g_chan[0].u_channel.u_guard.u_state_tmr.copy1_q)
        5: `TB_UPSET(u_dut.g_chan[1].u_channel.u_guard.u_state_tmr.copy2_q)
        6: `TB_UPSET(u_dut.g_chan[2].u_channel.u_guard.u_state_tmr.copy0_q)
        7: `TB_UPSET(u_dut.g_chan[3].u_channel.u_guard.u_state_tmr.copy1_q)
        8: `TB_UPSET(u_dut.g_chan[1].u_channel.u_gate.u_bias_tmr.copy0_q)
        9: `TB_UPSET(u_dut.u_master.u_count_tmr.copy2_q)
        10: `TB_UPSET(u_dut.u_master.u_count_tmr.copy0_q)
        11: `TB_UPSET(u_dut.u_offset.u_seq_tmr.copy1_q)
        12: `TB_UPSET(u_dut.g_chan[2].u_channel.u_state_tmr.copy1_q)
        13: `TB_UPSET(u_dut.u_master.u_limits_tmr.copy1_q)
        14: `TB_UPSET(u_dut.u_master.u_tick_tmr.copy1_q)
        15: `TB_UPSET(u_dut.g_chan[1].u_channel.u_modulator.u_pipe_tmr.copy0_q)
        16: `TB_UPSET(u_dut.g_chan[3].u_channel.u_modulator.u_pipe_tmr.copy2_q)
        17: `TB_UPSET(u_dut.g_chan[0].u_channel.u_modulator.u_pipe_tmr.copy1_q)
        default: `TB_UPSET(u_dut.g_chan[0].u_channel.u_guard.u_state_tmr.copy2_q)
      endcase
      upsets++;
      wait_cycles(4);
      if (tmr_err_seen > prior_count) begin
        flagged++;
      end else begin
        fail($sformatf("upset %0d in target %0d not flagged", upsets, target));
      end
    end
    wait_cycles(4 * 192);
    $display("%0d single-bit upsets in voted registers, %0d flagged on dpwm_scrub_tmr_err", upsets,
             flagged);
  endtask

  // One chosen bit flipped between two edges
  `define TB_FLIP(path, index) \
      begin \
        upset_word = 64'(path) ^ (64'd1 << (index)); \
        force path = upset_word[$bits(path)-1:0]; \
        #1 release path; \
      end

  // The integrator and step of channel 0 in one copy of its voted word, and
  // the duty registers. A run can point these at other registers to compare
  // designs.
`ifndef TB_CORR_PATH
  `define TB_CORR_PATH u_dut.u_mixer.g_equal[0].u_equal_tmr.copy1_q
  `define TB_CORR_BIT 14
`endif
`ifndef TB_DUTY_PATH
  `define TB_DUTY_PATH u_dut.u_mixer.u_duty_tmr.copy0_q
`endif
`ifndef TB_STEP_PATH
  `define TB_STEP_PATH u_dut.u_mixer.g_equal[0].u_equal_tmr.copy2_q
  `define TB_STEP_BIT 37
`endif

  localparam int SCRUB_PASS = 4096;
  localparam int TABLE_REPAIR = 2027;
  localparam int UPDATE_GAP = 16;

  typedef enum int {
    MIX_INTEGRATOR,
    MIX_STEP,
    MIX_WORD,
    MIX_DUTY,
    MIX_ROUNDED
  } mix_target_e;

  // Upsets in the duty mixer. Each case runs channels 0 to n - 1 with a word
  // pattern that gives every channel its own correction, flips the top bit
  // of one register and watches the duty registers against the model, which
  // is never upset. Voted registers must not change a duty register, and
  // the effect of any other must be gone within one scrub pass.
  task automatic upset_mixer_case(int period, int n, mix_target_e target);
    logic [NUM_CH-1:0] mask;
    int prior_count;
    bit voted;
    longint upset_at;
    longint effect;
    longint limit;
    reset_dut();
    set_config(period, 2, 4, 4, 1'b0);
    mask = '0;
    for (int k = 0; k < n; k++) mask[k] = 1'b1;
    run_with(mask);
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(rng.range(-20, 20));
    for (int i = 0; i < 12; i++) loop_pattern.push_back(rng.range(-12, 12));
    loop_low  = 28 * 16 + 9;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(40 * period + rng.range(0, period));

    set_checks(CHECK_NONE);
    duty_watch = 1;
    duty_diff_last = -1;
    duty_diff_max = 0;
    prior_count = tmr_err_seen;
    voted = 1'b1;
    limit = SCRUB_PASS;
    case (target)
      MIX_INTEGRATOR: `TB_FLIP(`TB_CORR_PATH, `TB_CORR_BIT)
      MIX_STEP: begin
        // The step is read only in the cycle after it is written
        do @(negedge clk); while (!u_dut.dpwm_all_period_tick);
        wait_cycles(4);
        `TB_FLIP(`TB_STEP_PATH, `TB_STEP_BIT)
      end
      MIX_WORD: `TB_FLIP(u_dut.u_mixer.u_common_tmr.copy2_q, 60)
      MIX_DUTY: `TB_FLIP(`TB_DUTY_PATH, DUTY_W - 1)
      default: begin
        // The rounded correction matters only in a cycle that writes
        do begin
          @(negedge clk);
          #1;
        end while (!duty_s6.valid);
        `TB_FLIP(u_dut.u_mixer.equal_corr[0], 6)
        voted = 1'b0;
        limit = UPDATE_GAP;
      end
    endcase
    upset_at = cycle;
    wait_cycles(4);
    if (voted && tmr_err_seen == prior_count) fail($sformatf("%s upset not flagged", target.name()));
    wait_cycles(SCRUB_PASS + 4 * period);

    effect = (duty_diff_last < 0) ? 0 : duty_diff_last - upset_at;
    $display("%s upset at N=%0d P=%0d: duty registers differ for %0d cycles, by up to %0d LSB",
             target.name(), n, period, effect, duty_diff_max);
    if (voted && duty_diff_last >= 0) begin
      fail($sformatf("%s upset changed a duty register", target.name()));
    end
    if (!voted && duty_diff_last < 0) begin
      fail($sformatf("%s upset changed no duty register, nothing was measured", target.name()));
    end
    if (effect > limit) begin
      fail($sformatf("%s upset lasted %0d cycles, more than %0d", target.name(), effect, limit));
    end

    // Widths exact again from the model
    duty_watch = 0;
    wait_cycles(2 * period);
    set_checks(CHECK_EXACT);
    wait_cycles(8 * period);
  endtask

  task automatic test_upset_mixer();
    int few;
    few = (NUM_CH > 4) ? 6 : NUM_CH;
    upset_mixer_case(192, 1, MIX_INTEGRATOR);
    upset_mixer_case(255, 2, MIX_INTEGRATOR);
    upset_mixer_case(192, few, MIX_INTEGRATOR);
    upset_mixer_case(255, 2, MIX_STEP);
    upset_mixer_case(192, few, MIX_WORD);
    upset_mixer_case(192, few, MIX_DUTY);
    upset_mixer_case(255, 1, MIX_DUTY);
    upset_mixer_case(192, 3, MIX_ROUNDED);
  endtask

  // Sample correction: a word pattern that repeats every period gives each
  // channel its own latched word, and the corrections must settle on minus its
  // distance from the mean, while every duty register stays exact
  task automatic test_equalize();
    int word[NUM_CH];
    real mean;
    int expected;
    int got;
    int sum;
    int largest;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) trim[ch] = trim_t'(rng.range(-20, 20));
    run_with('1);
    set_checks(CHECK_EXACT);
    for (int i = 0; i < 12; i++) loop_pattern.push_back(rng.range(-12, 12));
    loop_low  = 28 * 16 + 9;
    loop_auto = 1;
    wait_cycles(80 * 192);

    mean = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      longint start;
      start = monitor[ch].pulses[$].rise - spec_dead - 1;
      word[ch] = word_hist[int'((start - 2) % HIST)];
      mean += real'(word[ch]) / real'(NUM_CH);
    end
    sum = 0;
    largest = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expected = int'($floor(mean - real'(word[ch]) + 0.5));
      got = int'(signed'(u_dut.u_mixer.equal_corr[ch]));
      sum += got;
      if (got > largest) largest = got;
      if (-got > largest) largest = -got;
      $display("ch%0d latched word 0x%03h, correction %0d, expected %0d (mean 0x%03h + %0.3f)", ch,
               word[ch], got, expected, int'(mean), mean - $floor(mean));
      if (got - expected > 1 || expected - got > 1) begin
        fail($sformatf("ch%0d correction %0d, expected %0d", ch, got, expected));
      end
    end
    $display("corrections sum to %0d, largest %0d, largest seen by the model %0d", sum, largest,
             eq_corr_max);
    if (sum > int'(NUM_CH) / 2 || -sum > int'(NUM_CH) / 2) begin
      fail($sformatf("corrections sum to %0d", sum));
    end
    if (largest < 2) fail("the word pattern gave no correction to check");

    // A channel that leaves ACTIVE drops its correction
    role[2] = ROLE_SHED;
    count_roles();
    wait_cycles(3);
    if (u_dut.u_mixer.equal_corr[2] != '0) fail("correction of a shed channel not cleared");
    wait_cycles(20 * 192);
  endtask

  // An upset offset table entry is rewritten within 2,027 cycles, the
  // 2,016-cycle refresh plus the 11 cycles of one walk
  logic [NUM_CH-1:0][CNT_W+DUTY_FRAC_W-1:0] table_word;

  task automatic test_upset_table();
    logic [NUM_CH-1:0] mask;
    int order[$];
    int n;
    longint settled;
    n = NUM_CH - 1;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    mask = '1;
    mask[0] = 1'b0;
    run_with(mask);
    loop_duty = 20 * 16 + 3;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    for (int ch = 0; ch < NUM_CH; ch++) if (mask[ch]) order.push_back(ch);
    wait_cycles(6 * 192);

    for (int trial = 0; trial < 5; trial++) begin
      int position;
      int ch;
      real expected;
      longint upset_at;
      int repaired;
      position = rng.range(1, n - 1);
      ch = order[position];
      if (trial == 0) begin
        // Worst case: the upset lands just after the walk rewrote the entry
        do
        @(negedge clk);
        while (!(u_dut.u_offset.state_q.phase == 2'd2 && u_dut.u_offset.state_q.index == ch));
        @(negedge clk);
      end else begin
        wait_cycles(rng.range(100, 3000));
      end
      expected = real'(position) * 192.0 / real'(n);
      table_word = u_dut.u_offset.table_q;
      table_word[ch] = table_word[ch] ^ 12'h280;
      force u_dut.u_offset.table_q = table_word;
      #1 release u_dut.u_offset.table_q;
      @(negedge clk);
      upset_at = cycle;
      repaired = -1;
      for (int t = 0; t < 5000 && repaired < 0; t++) begin
        real value;
        @(negedge clk);
        value = real'(u_dut.u_offset.table_q[ch]) / 16.0;
        if (value - expected <= 1.0 / 16.0 && expected - value <= 1.0 / 16.0) repaired = t + 1;
      end
      $display(
          "table upset at ch%0d (position %0d): entry back within 1/16 count of %0.4f after %0d cycles",
          ch, position, expected, repaired);
      if (repaired < 0 || repaired > TABLE_REPAIR) fail("offset table not repaired within 2,027 cycles");
    end
    wait_cycles(6 * 192);
    settled = cycle;
    wait_cycles(36 * 192);
    measure_offsets(mask, settled, "after table upsets");
  endtask

  // Upsets in the offset placement: a channel's fraction accumulator and its
  // next value, the start value it latches, the step and running sum of the
  // table walk and the standby layout select. Widths stay exact and every
  // pulse keeps its bounds throughout, and one scrub pass later every mean
  // offset is back within 1/16 count and the table is exact again.
  task automatic test_upset_place();
    logic [NUM_CH-1:0] mask;
    int n;
    int period;
    longint settled;
    real expected;
    n = (NUM_CH > 4) ? 5 : 3;
    period = (NUM_CH > 4) ? 192 : 200;
    reset_dut();
    set_config(period, 2, 4, 4, 1'b1);
    mask = '0;
    for (int k = 0; k < n; k++) mask[k] = 1'b1;
    run_with(mask);
    loop_duty = 20 * 16 + 7;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(12 * period);

    for (int trial = 0; trial < 6; trial++) begin
      longint upset_at;
      int repaired;
      case (trial)
        0: `TB_FLIP(u_dut.g_chan[1].u_channel.place_acc_q, DUTY_FRAC_W - 1)
        1: begin
          // Taken as the next start value only at a period start
          do @(negedge clk); while (!u_dut.g_chan[2].u_channel.start);
          `TB_FLIP(u_dut.g_chan[2].u_channel.place_start_q, CNT_W - 1)
        end
        2: begin
          // The running sum during the walk, ahead of the entry of channel 2
          do
          @(negedge clk);
          while (!(u_dut.u_offset.state_q.phase == 2'd2 && u_dut.u_offset.state_q.index == 2));
          `TB_FLIP(u_dut.u_offset.sum_q, 22)
        end
        3: begin
          do
          @(negedge clk);
          while (!(u_dut.u_offset.state_q.phase == 2'd2 && u_dut.u_offset.state_q.index == 1));
          `TB_FLIP(u_dut.u_offset.step_q, 20)
        end
        4: begin
          do @(negedge clk); while (!u_dut.g_chan[2].u_channel.start);
          `TB_FLIP(u_dut.g_chan[2].u_channel.place_acc_next_q, DUTY_FRAC_W - 1)
        end
        default: `TB_FLIP(u_dut.layout_mirror_q, 0)
      endcase
      upset_at = cycle;
      repaired = -1;
      expected = 2.0 * real'(period) / real'(n);
      for (int t = 0; t < SCRUB_PASS + 16; t++) begin
        real value;
        @(negedge clk);
        value = real'(u_dut.u_offset.table_q[2]) / 16.0;
        if (value - expected > 1.0 / 16.0 || expected - value > 1.0 / 16.0) repaired = -1;
        else if (repaired < 0) repaired = t + 1;
      end
      $display("placement upset %0d: table entry of ch2 exact from %0d cycles after the upset",
               trial, repaired);

      // The start value upset must have moved a period start of channel 2
      if (trial == 1) begin
        int first;
        longint longest;
        first = first_rise_after(2, upset_at);
        longest = 0;
        for (int i = first; i > 0 && i < first + 3 && i < monitor[2].pulses.size(); i++) begin
          longint gap;
          gap = monitor[2].pulses[i].rise - monitor[2].pulses[i-1].rise;
          if (gap > longest) longest = gap;
        end
        $display("start value upset: longest period of ch2 after it %0d cycles", longest);
        if (longest < period + 64) fail("the start value upset moved no period start");
      end
      if (repaired < 0 || repaired > SCRUB_PASS) fail("offset table not repaired within one pass");
      settled = cycle;
      wait_cycles(36 * period);
      measure_offsets(mask, settled, $sformatf("one pass after placement upset %0d", trial));
    end
  endtask

  // Channels that start switching together, as at a pre-biased start, where
  // the phase manager turns them ACTIVE in the cycle after a tick and the
  // sequencer raises run a few cycles later. Each first pulse must sit at the
  // channel's own offset, never on the start value of the empty table, and
  // come within one period and five cycles of run, so a channel whose offset
  // lies in the first half period does not lose its first period.
  task automatic test_first_start();
    longint run_cycle;
    longint first_rise[NUM_CH];
    reset_dut();
    set_config(192, 2, 4, 4, 1'b0);
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_WAKING;
    bias_en = '1;
    ready = '1;
    own = 1'b1;
    count_roles();
    loop_duty = 20 * 16;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(4 * 192);

    wait_tick();
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_ACTIVE;
    count_roles();
    wait_cycles(3);
    seq.run = 1'b1;
    run_cycle = cycle;
    wait_cycles(3 * 192);

    for (int ch = 0; ch < NUM_CH; ch++) begin
      int index;
      int expected;
      longint rise;
      longint tick;
      index = first_rise_after(ch, run_cycle);
      first_rise[ch] = -1;
      if (index < 0) begin
        fail($sformatf("first start: ch%0d never switched", ch));
        continue;
      end
      rise = monitor[ch].pulses[index].rise;
      first_rise[ch] = rise;
      tick = -1;
      foreach (tick_cycles[k]) if (tick_cycles[k] < rise) tick = tick_cycles[k];
      expected = ch * spec_period / NUM_CH + spec_dead + 2;
      $display("first start: ch%0d first pulse %0d cycles after run, tick + %0d (expected tick + %0d)",
               ch, rise - run_cycle, rise - tick, expected);
      if (rise - tick != expected) begin
        fail($sformatf("first start: ch%0d turned on at tick + %0d, expected tick + %0d", ch,
                       rise - tick, expected));
      end
      if (rise - run_cycle > spec_period + 5) begin
        fail($sformatf("first start: ch%0d waited %0d cycles", ch, rise - run_cycle));
      end
    end
    for (int ch = 1; ch < NUM_CH; ch++) begin
      if (first_rise[ch] >= 0 && first_rise[ch] == first_rise[0]) begin
        fail($sformatf("first start: ch%0d turned on together with ch0", ch));
      end
    end
  endtask

  // Directed override timing on one phase at offset 0, whose high interval
  // begins dead_time + 2 cycles after the period tick
  task automatic wait_tick();
    do @(negedge clk); while (!period_tick);
  endtask

  function automatic string level_name(int level);
    return (level == LEVEL_HIGH) ? "high" : ((level == LEVEL_LOW) ? "low" : "tri-state");
  endfunction

  // Levels of channel 0 over [first, last], checked once they are in the past
  task automatic expect_levels(longint first, longint last, int level, string label);
    while (cycle <= last + 1) @(negedge clk);
    for (longint t = first; t <= last; t++) begin
      if (level_hist[int'(t%HIST)][0] != level) begin
        fail($sformatf(
             "%s: ch0 %s at cycle %0d, expected %s",
             label,
             level_name(
                 level_hist[int'(t%HIST)][0]
             ),
             t,
             level_name(
                 level
             )
             ));
        break;
      end
    end
  endtask

  task automatic expect_pulse(longint rise, int width, string label);
    expect_levels(rise - spec_dead, rise - 1, LEVEL_TRI, {label, " dead time before"});
    expect_levels(rise, rise + width - 1, LEVEL_HIGH, {label, " high"});
    expect_levels(rise + width, rise + width + spec_dead - 1, LEVEL_TRI, {label, " dead time after"});
    $display("%s: pulse at tick + %0d, %0d counts", label, spec_dead + 2, width);
  endtask

  task automatic test_cuts();
    longint t;
    int on;
    int rise;
    reset_dut();
    set_config(192, 3, 6, 8, 1'b0);
    run_with('0 | 1);
    on = 26;
    loop_duty = on * 16;
    loop_auto = 1;
    rise = spec_dead + 2;
    wait_cycles(6 * 192);

    // Undisturbed period
    wait_tick();
    t = cycle;
    expect_pulse(t + rise, on, "normal");

    // neg_limit in the low interval holds tri-state until the next period
    wait_tick();
    t = cycle;
    wait_cycles(80);
    neg_limit[0] = 1'b1;
    wait_cycles(16);
    neg_limit[0] = 1'b0;
    expect_levels(t + 81, t + 192 + rise - 1, LEVEL_TRI, "neg_limit");
    expect_pulse(t + 192 + rise, on, "after neg_limit");

    // oc_fast in the second high cycle ends the pulse after min_on
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    oc_fast[0] = 1'b1;
    wait_cycles(16);
    oc_fast[0] = 1'b0;
    expect_pulse(t + rise, spec_min_on, "oc_fast");
    expect_levels(t + rise + spec_min_on + spec_dead, t + 192, LEVEL_LOW, "oc_fast rest of period");
    expect_pulse(t + 192 + rise, on, "after oc_fast");

    // oc_fast across a period start suppresses that period's pulse
    wait_tick();
    t = cycle;
    wait_cycles(180);
    oc_fast[0] = 1'b1;
    wait_cycles(30);
    oc_fast[0] = 1'b0;
    expect_levels(t + 192, t + 384, LEVEL_LOW, "oc_fast at period start");
    expect_pulse(t + 384 + rise, on, "after oc_fast at period start");

    // oc_fast only in the cycle of the period start still blocks the period
    wait_tick();
    t = cycle;
    wait_cycles(192);
    oc_fast[0] = 1'b1;
    @(negedge clk);
    oc_fast[0] = 1'b0;
    expect_levels(t + 192, t + 384, LEVEL_LOW, "oc_fast in the period start cycle");
    expect_pulse(t + 384 + rise, on, "after oc_fast in the period start cycle");

    // A short blank that ends inside the high window still blocks the period
    wait_tick();
    t = cycle;
    wait_cycles(2);
    trans.blank = 1'b1;
    wait_cycles(4);
    trans.blank = 1'b0;
    expect_levels(t + 2, t + 1 + spec_dead, LEVEL_TRI, "short blank, begun dead time");
    expect_levels(t + 2 + spec_dead, t + 192, LEVEL_LOW, "short blank");
    expect_pulse(t + 192 + rise, on, "after short blank");

    // Blank in the second high cycle, and blank across a period start
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    trans.blank = 1'b1;
    wait_cycles(50);
    trans.blank = 1'b0;
    expect_pulse(t + rise, spec_min_on, "blank");
    expect_pulse(t + 192 + rise, on, "after blank");
    wait_tick();
    t = cycle;
    wait_cycles(150);
    trans.blank = 1'b1;
    wait_cycles(100);
    trans.blank = 1'b0;
    expect_levels(t + 192, t + 384, LEVEL_LOW, "blank over period start");
    expect_pulse(t + 384 + rise, on, "after blank over period start");

    // Shutdown in the high interval tri-states the next cycle
    wait_tick();
    t = cycle;
    wait_cycles(rise + 2);
    prot.shutdown = 1'b1;
    wait_cycles(20);
    prot.shutdown = 1'b0;
    expect_levels(t + rise, t + rise + 2, LEVEL_HIGH, "shutdown pulse start");
    expect_levels(t + rise + 3, t + 192 + rise - 1, LEVEL_TRI, "shutdown");
    expect_pulse(t + 192 + rise, on, "after shutdown");

    // ov_hold in the high interval: min_on, dead time, then the low side
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    prot.ov_hold = 1'b1;
    wait_cycles(100);
    prot.ov_hold = 1'b0;
    expect_pulse(t + rise, spec_min_on, "ov_hold");
    expect_levels(t + rise + spec_min_on + spec_dead, t + rise + 101, LEVEL_LOW, "ov_hold low side");
    expect_pulse(t + 192 + rise, on, "after ov_hold");

    // All-on from the low interval: dead time, then high until it ends,
    // and the channel's own pulse comes back at its next period start
    wait_tick();
    t = cycle;
    wait_cycles(100);
    trans.allon = 1'b1;
    wait_cycles(40);
    trans.allon = 1'b0;
    expect_levels(t + 101, t + 103, LEVEL_TRI, "all-on dead time");
    expect_levels(t + 104, t + 140, LEVEL_HIGH, "all-on high");
    expect_levels(t + 141, t + 143, LEVEL_TRI, "all-on dead time after");
    expect_levels(t + 144, t + 192, LEVEL_LOW, "all-on rest of period");
    expect_pulse(t + 192 + rise, on, "after all-on");

    // Short all-on inside the high interval: the pulse keeps its own end
    wait_tick();
    t = cycle;
    wait_cycles(10);
    trans.allon = 1'b1;
    wait_cycles(8);
    trans.allon = 1'b0;
    expect_pulse(t + rise, on, "all-on inside the pulse");
    expect_levels(t + rise + on + spec_dead, t + 193, LEVEL_LOW, "all-on inside the pulse, low side");
    expect_pulse(t + 192 + rise, on, "after all-on inside the pulse");

    // All-on over a period start: allon reaches the channel in cycles t + 182 to t + 197, the
    // period starts in t + 193 with k = 11, so the joined high interval ends in C + D + on - k
    wait_tick();
    t = cycle;
    wait_cycles(182);
    trans.allon = 1'b1;
    wait_cycles(16);
    trans.allon = 1'b0;
    expect_levels(t + 183, t + 185, LEVEL_TRI, "all-on over a period start, dead time");
    expect_levels(t + 186, t + 193 + spec_dead + on - 11, LEVEL_HIGH,
                  "all-on over a period start, joined high");
    expect_levels(t + 194 + spec_dead + on - 11, t + 193 + 2 * spec_dead + on - 11, LEVEL_TRI,
                  "all-on over a period start, dead time after");
    expect_levels(t + 194 + 2 * spec_dead + on - 11, t + 385, LEVEL_LOW,
                  "all-on over a period start, low side");
    expect_pulse(t + 384 + rise, on, "after all-on over a period start");

    // run low before the pulse: this period still switches, the next is
    // tri-stated, and run back inside the high window waits a period
    wait_tick();
    t = cycle;
    wait_cycles(10);
    seq.run = 1'b0;
    expect_pulse(t + rise, on, "run low, last pulse");
    expect_levels(t + 194, t + 3 * 192, LEVEL_TRI, "run low");
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    seq.run = 1'b1;
    expect_levels(t + rise, t + 192 + rise - spec_dead - 2, LEVEL_TRI, "run back mid-window");
    expect_pulse(t + 192 + rise, on, "run back");

    // Ready back inside the high window waits for the next period start
    wait_tick();
    t = cycle;
    wait_cycles(40);
    ready[0] = 1'b0;
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    ready[0] = 1'b1;
    expect_levels(t + rise, t + 192 + rise - spec_dead - 1, LEVEL_TRI, "ready back mid-window");
    expect_pulse(t + 192 + rise, on, "ready back");

    // Bias back on a ready stage inside the high window
    wait_tick();
    t = cycle;
    wait_cycles(40);
    bias_en[0] = 1'b0;
    wait_tick();
    t = cycle;
    wait_cycles(rise + 1);
    bias_en[0] = 1'b1;
    expect_levels(t + rise, t + 192 + rise - spec_dead - 1, LEVEL_TRI, "bias back mid-window");
    expect_pulse(t + 192 + rise, on, "bias back");
    bias_at_decision(rise, on);
  endtask

  // Bias back exactly in the cycle of the period start decision: the gate
  // wants bias in the previous cycle too, so that period stays tri-stated
  task automatic bias_at_decision(int rise, int on);
    longint t;
    wait_tick();
    wait_cycles(40);
    bias_en[0] = 1'b0;
    wait_cycles(190 - 40 - 1);
    do @(negedge clk); while (!(u_dut.master_count == 8'd191));
    t = cycle + 1;
    bias_en[0] = 1'b1;
    @(negedge clk);
    expect_levels(t, t + 192, LEVEL_TRI, "bias back at the period start");
    expect_pulse(t + 192 + rise, on, "after bias at the period start");
  endtask

  // Level of channel 0 in a cycle, from the pin sequence of the specification,
  // for a period start in cycle start
  function automatic int scheduled_level(longint at, longint start, int on);
    int k;
    k = int'((at - start) % spec_period);
    if (k < 0) k += spec_period;
    if (k >= 1 && k <= spec_dead) return LEVEL_TRI;
    if (k > spec_dead && k <= spec_dead + on) return LEVEL_HIGH;
    if (k > spec_dead + on && k <= 2 * spec_dead + on) return LEVEL_TRI;
    return LEVEL_LOW;
  endfunction

  // Gate causes, written as the next values of their source flops
  localparam int CAUSE_RETIRE = 0;
  localparam int CAUSE_READY = 1;
  localparam int CAUSE_OWN = 2;
  localparam int CAUSE_ALL = 3;

  function automatic void apply_cause(int cause, bit closed);
    if (cause == CAUSE_RETIRE || cause == CAUSE_ALL) begin
      role[0] = closed ? ROLE_RETIRED : ROLE_ACTIVE;
      bias_en[0] = !closed;
    end
    if (cause == CAUSE_READY || cause == CAUSE_ALL) ready[0] = !closed;
    if (cause == CAUSE_OWN || cause == CAUSE_ALL) own = !closed;
  endfunction

  // Retirement, ready loss and ownership loss of channel 0 on the edge of every
  // level change of its pins, and one edge before and after it. The pins must
  // keep the scheduled level up to that edge and be tri-stated from it on.
  task automatic test_gate_edges();
    string cause_names[4] = '{"retire", "ready", "ownership", "all three"};
    string shift_names[3] = '{"an edge before", "on the edge of", "an edge after"};
    int deads[2] = '{3, 0};
    int cases;
    reset_dut();
    cases = 0;
    foreach (deads[d]) begin
      int on;
      int rise;
      int edges[$];
      string edge_names[$];
      set_config(192, deads[d], 6, 8, 1'b0);
      run_with('0 | 1);
      on = 26;
      loop_duty = on * 16;
      loop_auto = 1;
      rise = spec_dead + 2;
      wait_cycles(6 * 192);

      // Cycles of the new level, counted from the negedge after the tick
      edges.delete();
      edge_names.delete();
      if (spec_dead != 0) begin
        edges = '{rise, rise + on, rise + on + spec_dead, 192 + rise - spec_dead};
        edge_names = '{"tri to high", "high to tri", "tri to low", "low to tri"};
      end else begin
        edges = '{rise, rise + on};
        edge_names = '{"low to high", "high to low"};
      end

      foreach (edges[e]) begin
        for (int cause = CAUSE_RETIRE; cause <= CAUSE_ALL; cause++) begin
          for (int shift = -1; shift <= 1; shift++) begin
            longint t;
            longint cut_at;
            string label;
            label = $sformatf("dead %0d, %s %s %s", spec_dead, cause_names[cause],
                              shift_names[shift+1], edge_names[e]);
            wait_tick();
            t = cycle;
            expect_pulse(t + rise, on, {label, ", undisturbed"});
            wait_tick();
            t = cycle;
            cut_at = t + edges[e] + shift;
            while (cycle < cut_at - 1) @(negedge clk);
            apply_cause(cause, 1'b1);
            wait_cycles(12);
            apply_cause(cause, 1'b0);
            while (cycle <= cut_at + 10) @(negedge clk);
            for (longint at = cut_at - 4; at <= cut_at + 8; at++) begin
              int want;
              int seen;
              want = (at < cut_at) ? scheduled_level(at, t + 1, on) : LEVEL_TRI;
              seen = level_hist[int'(at % HIST)][0];
              if (seen != want) begin
                fail($sformatf("%s: ch0 %s at cycle %0d (cut edge %0d), expected %s", label,
                               level_name(seen), at, cut_at, level_name(want)));
                break;
              end
            end
            cases++;
            wait_cycles(3 * 192);
          end
        end
      end
    end
    $display("%0d gate cases, every pin level as specified", cases);
    if (failures == 0 && cases != 72) fail("wrong number of gate cases");
  endtask

  // The worked example of the specification: six phases at 192 counts, then
  // channel 3 retired
  task automatic test_example();
    logic [NUM_CH-1:0] mask;
    longint settled;
    int start_index;
    int long_pulses;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    mask = '0;
    for (int ch = 0; ch < 6 && ch < NUM_CH; ch++) mask[ch] = 1'b1;
    run_with(mask);
    for (int ch = 6; ch < NUM_CH; ch++) role[ch] = ROLE_SPARE;
    count_roles();
    loop_duty = 'h1E7;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(6 * 192);
    settled = cycle;
    start_index = monitor[0].pulses.size();
    wait_cycles(36 * 192);
    measure_offsets(mask, settled, "example");
    long_pulses = 0;
    for (int i = start_index; i < start_index + 32; i++) begin
      if (monitor[0].pulses[i].width == 31) long_pulses++;
    end
    $display("example: %0d of 32 pulses of ch0 are 31 counts wide", long_pulses);
    if (long_pulses != 14) fail("expected 14 pulses of 31 counts in 32");

    // Retire channel 3, N drops to five
    role[3] = ROLE_RETIRED;
    bias_en[3] = 1'b0;
    mask[3] = 1'b0;
    count_roles();
    wait_cycles(6 * 192);
    settled = cycle;
    wait_cycles(36 * 192);
    measure_offsets(mask, settled, "example after retirement");
  endtask

  // Reset in the middle of switching: pins tri-stated at once and during
  // reset, a duty update in the first cycle after it is taken, and the first
  // pulses after it are whole
  task automatic test_reset();
    int resets;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('1);
    loop_duty = 33 * 16 + 9;
    loop_auto = 1;
    set_checks(CHECK_EXACT);
    wait_cycles(6 * 192);
    resets = 0;
    repeat (4) begin
      int hold;
      wait_cycles(rng.range(1, 400));
      #3;
      rst_n = 1'b0;
      #1;
      if (stage_pwm_en != '0 || stage_pwm != '0) fail("pins driven at reset assertion");
      hold = rng.range(1, 20);
      repeat (hold) begin
        @(negedge clk);
        if (stage_pwm_en != '0 || stage_pwm != '0) fail("pins driven during reset");
      end
      for (int ch = 0; ch < NUM_CH; ch++) monitor[ch].reset();
      rst_n = 1'b1;
      loop_auto = 0;
      duty_s6.valid = 1'b1;
      duty_s6.duty = duty_t'(rng.range(20 * 16, 50 * 16));
      @(negedge clk);
      duty_s6.valid = 1'b0;
      loop_duty = int'(duty_s6.duty);
      loop_phase = 0;
      loop_auto = 1;
      wait_cycles(8 * 192);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (monitor[ch].pulses.size() < 6) begin
          fail($sformatf("ch%0d: only %0d pulses after reset", ch, monitor[ch].pulses.size()));
        end
      end
      resets++;
    end
    $display("%0d resets in mid-traffic, every pulse after them checked", resets);
  endtask

  // Restart after a hiccup, as the top level runs it: the registers hold a
  // wide word when run falls, the loop sends nothing while run is low, and
  // the preload of the start comes two cycles after run rises. We raise run
  // at every phase within one channel spacing, so in some restarts a channel
  // decides its first period before the preload is in. No first pulse may be
  // wider than the preload word allows.
  task automatic test_restart();
    localparam int WIDE = 1537;
    localparam int PRELOAD = 4;
    int bound;
    int checked;
    int restarts;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('1);
    set_checks(CHECK_RANGE);
    loop_duty = WIDE;
    loop_auto = 1;
    wait_cycles(6 * 192);
    bound = spec_limit((PRELOAD >> 4) + 1);
    checked = 0;
    restarts = 0;
    for (int phase = 0; phase < spec_period / NUM_CH; phase++) begin
      longint run_cycle;

      // Hiccup
      wait_cycles(rng.range(1, 191));
      loop_auto = 0;
      seq.run = 1'b0;
      @(negedge clk);
      duty_s6.valid = 1'b0;
      wait_cycles(3 * 192);

      // Restart with the preload two cycles behind run
      wait_tick();
      wait_cycles(phase);
      seq.run = 1'b1;
      run_cycle = cycle;
      wait_cycles(2);
      duty_s6.valid = 1'b1;
      duty_s6.duty = duty_t'(PRELOAD);
      @(negedge clk);
      duty_s6.valid = 1'b0;
      loop_duty = PRELOAD;
      loop_phase = 0;
      loop_auto = 1;
      wait_cycles(2 * 192);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        foreach (monitor[ch].pulses[i]) begin
          if (monitor[ch].pulses[i].rise > run_cycle) begin
            checked++;
            if (monitor[ch].pulses[i].width > bound) begin
              fail($sformatf(
                   "restart at tick + %0d: ch%0d pulse %0d cycles after run is %0d counts, preload allows %0d",
                   phase, ch, monitor[ch].pulses[i].rise - run_cycle,
                   monitor[ch].pulses[i].width, bound));
            end
          end
        end
      end

      // Back to the wide word
      loop_duty = WIDE;
      wait_cycles(4 * 192);
      restarts++;
    end
    $display("%0d restarts, %0d pulses after them against the preload bound of %0d counts",
             restarts, checked, bound);
    if (checked == 0) fail("no pulse after any restart");
  endtask

  // First pulse of a restart in CCM. As in test_restart, but the preload is
  // 20 counts, so every period that takes it has a pulse. No channel may have
  // its low side on before its first pulse after run rises, and that pulse
  // may be no wider than the preload allows.
  task automatic test_first_wait();
    localparam int WIDE = 1537;
    localparam int PRELOAD = 320;
    int bound;
    int checked;
    int restarts;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    run_with('1);
    set_checks(CHECK_RANGE);
    loop_duty = WIDE;
    loop_auto = 1;
    wait_cycles(6 * 192);
    bound = spec_limit((PRELOAD >> 4) + 1);
    checked = 0;
    restarts = 0;
    for (int phase = 0; phase < spec_period / NUM_CH; phase++) begin
      int low_cycles[NUM_CH];
      int first_width[NUM_CH];
      bit seen_high[NUM_CH];
      bit ended[NUM_CH];

      // Hiccup
      wait_cycles(rng.range(1, 191));
      loop_auto = 0;
      seq.run = 1'b0;
      @(negedge clk);
      duty_s6.valid = 1'b0;
      wait_cycles(3 * 192);

      // Restart with the preload two cycles behind run, pins watched from run
      wait_tick();
      wait_cycles(phase);
      seq.run = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        low_cycles[ch] = 0;
        first_width[ch] = 0;
        seen_high[ch] = 1'b0;
        ended[ch] = 1'b0;
      end
      fork
        begin
          wait_cycles(2);
          duty_s6.valid = 1'b1;
          duty_s6.duty = duty_t'(PRELOAD);
          @(negedge clk);
          duty_s6.valid = 1'b0;
          loop_duty = PRELOAD;
          loop_phase = 0;
          loop_auto = 1;
        end
        repeat (2 * 192) begin
          @(negedge clk);
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if (ended[ch]) continue;
            if (stage_pwm_en[ch] && stage_pwm[ch]) begin
              seen_high[ch] = 1'b1;
              first_width[ch]++;
            end else if (seen_high[ch]) begin
              ended[ch] = 1'b1;
            end else if (stage_pwm_en[ch]) begin
              low_cycles[ch]++;
            end
          end
        end
      join
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!ended[ch]) begin
          fail($sformatf("restart at tick + %0d: ch%0d has no whole pulse in two periods", phase, ch));
          continue;
        end
        checked++;
        if (low_cycles[ch] != 0) begin
          fail($sformatf("restart at tick + %0d: ch%0d low side on for %0d cycles before its first pulse",
                         phase, ch, low_cycles[ch]));
        end
        if (first_width[ch] > bound) begin
          fail($sformatf("restart at tick + %0d: ch%0d first pulse %0d counts, preload allows %0d",
                         phase, ch, first_width[ch], bound));
        end
      end

      // Back to the wide word
      loop_duty = WIDE;
      wait_cycles(4 * 192);
      restarts++;
    end
    $display("%0d restarts, %0d first pulses checked", restarts, checked);
    if (checked == 0) fail("no first pulse checked");
  endtask

  // A cancel in the stop: every channel whose start came up while stop was
  // high takes its pulse when stop falls, with the on-time of its duty, and
  // its next pulse comes on its own offset unless the off-time rule delays it
  task automatic test_stop_cancel();
    int on_time;
    int dead;
    int min_off;
    reset_dut();
    dead = 15;
    min_off = 15;
    on_time = 60;
    set_config(192, dead, 4, min_off, 1'b0);
    loop_duty = on_time * 16;
    loop_auto = 1;
    set_checks(CHECK_RANGE);
    run_with('1);
    wait_cycles(10 * 192);

    // The stop is high in the cycles whose master count is 1 to stop_len, as
    // the owner's, so it is written at the falling edge of count 1 and cleared
    // at that of count stop_len + 1. A channel's start comes up when the count
    // meets its offset. Its rising edge follows the start by the dead time
    // plus the latency of the channel pipeline, which the pulse of channel 0
    // in the release instant (count 0) gives.
    for (int k = 0; k < 10; k++) begin
      logic [NUM_CH-1:0] due;
      longint release_at;
      longint cancel_at;
      int stop_len;
      int latency;
      @(negedge clk iff xs_count == 1);
      release_at = cycle - 1;
      xs_ctrl.stop = 1'b1;
      stop_len = (k == 0) ? 19 : (k == 1) ? 164 : rng.range(19, 164);
      due = '0;
      for (int ch = 1; ch < NUM_CH; ch++) due[ch] = (ch * 192 / NUM_CH) <= stop_len;
      wait_cycles(stop_len);
      xs_ctrl.stop = 1'b0;
      cancel_at = release_at + stop_len + 1;
      wait_cycles(3 * 192 + 100);
      latency = -1;
      foreach (monitor[0].pulses[i]) begin
        if (monitor[0].pulses[i].rise >= release_at && monitor[0].pulses[i].rise <= release_at + dead + 8)
          latency = int'(monitor[0].pulses[i].rise - release_at) - dead;
      end
      if (latency < 0) begin
        fail("no pulse of channel 0 in the release instant");
        continue;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        longint rises[$];
        int offset;
        offset = ch * 192 / NUM_CH;
        foreach (monitor[ch].pulses[i]) begin
          if (monitor[ch].pulses[i].rise > release_at + dead + latency)
            rises.push_back(monitor[ch].pulses[i].rise);
        end
        if (rises.size() < 2) begin
          fail($sformatf("ch%0d has %0d pulses in the three periods after a cancel at %0d", ch, rises.size(),
                         cancel_at - release_at));
          continue;
        end
        if (rises[0] < cancel_at) fail($sformatf("ch%0d started a pulse in the stop", ch));
        if (due[ch]) begin
          longint late_start;
          longint next_due;
          if (rises[0] - dead - latency != cancel_at) begin
            fail($sformatf("ch%0d due in a stop of %0d cycles started %0d cycles after the cancel", ch,
                           stop_len, rises[0] - dead - latency - cancel_at));
          end
          // The next start is its own offset, or the cycle after the counter
          // reaches the on-time plus min_off if that is later
          late_start = rises[0] - dead - latency;
          next_due = release_at + offset + 192;
          if (late_start + on_time + min_off + 1 > next_due) next_due = late_start + on_time + min_off + 1;
          if (rises[1] - dead - latency != next_due) begin
            fail($sformatf("ch%0d next start %0d cycles after the release, expected %0d", ch,
                           rises[1] - dead - latency - release_at, next_due - release_at));
          end
        end else if (ch != 0 && (rises[0] - dead - latency - release_at) % 192 != offset) begin
          fail($sformatf("ch%0d not due in the stop started at phase %0d", ch,
                         (rises[0] - dead - latency - release_at) % 192));
        end
      end
      wait_cycles(rng.range(1, 191));
    end
  endtask

  // Cross-strap: exported count, stop for a handover and alignment to the twin
  function automatic int rises_after(int ch, longint from_cycle);
    int count;
    count = 0;
    foreach (monitor[ch].pulses[i]) if (monitor[ch].pulses[i].rise > from_cycle) count++;
    return count;
  endfunction

  task automatic test_xs();
    longint stop_at;
    longint settled;
    int previous;
    int target;
    reset_dut();
    set_config(192, 2, 4, 4, 1'b1);
    loop_duty = 40 * 16 + 5;
    loop_auto = 1;
    set_checks(CHECK_RANGE);
    run_with('1);
    wait_cycles(10 * 192);

    // The export is the master count
    previous = int'(xs_count);
    repeat (400) begin
      @(negedge clk);
      if (int'(xs_count) != (previous + 1) % 192) begin
        fail($sformatf("exported count %0d after %0d", xs_count, previous));
      end
      previous = int'(xs_count);
    end

    // Stop at several instants: running pulses end, none starts later, all-on too
    for (int k = 0; k < 6; k++) begin
      wait_cycles(rng.range(1, 191));
      xs_ctrl.stop = 1'b1;
      stop_at = cycle;
      wait_cycles(192);
      pulse_allon(20);
      wait_cycles(2 * 192);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (rises_after(ch, stop_at + spec_dead + 2) != 0) begin
          fail($sformatf("ch%0d started a pulse under stop", ch));
        end
      end
      xs_ctrl.stop = 1'b0;
      stop_at = cycle;
      wait_cycles(3 * 192);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (rises_after(ch, stop_at) < 2) fail($sformatf("ch%0d did not resume after the stop", ch));
      end
    end

    // Alignment loads the count, and the channels keep their offsets
    for (int k = 0; k < 3; k++) begin
      wait_cycles(rng.range(1, 191));
      target = (k == 2) ? 250 : rng.range(0, 191);
      xs_ctrl.align = 1'b1;
      xs_ctrl.count = count_t'(target);
      @(negedge clk);
      xs_ctrl.align = 1'b0;
      if (int'(xs_count) != ((target > 191) ? 0 : target)) begin
        fail($sformatf("count %0d after an alignment to %0d", xs_count, target));
      end
      wait_cycles(6 * 192);
      settled = cycle;
      wait_cycles(36 * 192);
      measure_offsets('1, settled, $sformatf("after alignment %0d", k));
    end

    // A planned claim: the starts that come due while the claim is pending
    // fire in the first cycle of run, with the on-time of the updates that
    // came while it was pending. In the last round the loop is held, so the
    // registers stay cleared and those starts give no pulse.
    for (int k = 0; k < 5; k++) begin
      logic [NUM_CH-1:0] due;
      longint run_at;
      int gap;
      bit held;
      held = (k == 4);
      // Ownership is written a cycle ahead, as the next value of its flop
      xs_ctrl.stop = 1'b1;
      wait_cycles(2 * 192 - 1);
      own = 1'b0;
      @(negedge clk);
      seq.run = 1'b0;
      xs_ctrl.stop = 1'b0;
      wait_cycles(2 * 192 + rng.range(0, 191));
      if (held) begin
        @(negedge clk iff !duty_s6.valid);
        loop_auto = 0;
      end
      xs_ctrl.pending = 1'b1;
      due = '0;
      gap = rng.range(52, 64);
      for (int i = 0; i < gap; i++) begin
        @(negedge clk);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (i >= 2 && i < gap - 2 && int'(xs_count) == ch * 192 / NUM_CH) due[ch] = 1'b1;
        end
        if (i == gap - 2) own = 1'b1;
      end
      @(negedge clk);
      seq.run = 1'b1;
      run_at = cycle;
      wait_cycles(3);
      xs_ctrl.pending = 1'b0;
      loop_auto = 1;
      wait_cycles(2 * 192);
      if (due == '0) fail("no period start came due in the pending claim");
      for (int ch = 0; ch < NUM_CH; ch++) begin
        longint first;
        bit prompt;
        if (!due[ch]) continue;
        first = -1;
        foreach (monitor[ch].pulses[i]) begin
          if (first < 0 && monitor[ch].pulses[i].rise > run_at) first = monitor[ch].pulses[i].rise;
        end
        prompt = (first >= 0) && (first <= run_at + spec_dead + 4);
        if (prompt == held) begin
          fail($sformatf("ch%0d due in the pending claim turned on at %0d, run rose at %0d%s", ch,
                         first, run_at, held ? " with the loop held" : ""));
        end
      end
    end
  endtask
