// Phase fault detector scenarios, included in tb_balance

  // Buck plant of the detector scenarios, one phase per channel
  localparam real DET_VIN = 5.0;
  localparam real DET_DIODE = 0.7;
  localparam real DET_OHM = 10.0e-3;
  localparam real DET_A_PER_V = 12.5e-9 / 220.0e-9;
  localparam int unsigned DET_DEAD = 2;
  localparam int unsigned DET_MIN_ON = 4;

  // Detector fields as the register description gives their reset values
  localparam logic [7:0] SPEC_SHORT_RISE = 8'd16;
  localparam logic [3:0] SPEC_SHORT_COUNT = 4'd2;
  localparam logic [3:0] SPEC_STUCK_BAND = 4'd2;
  localparam logic [7:0] SPEC_OPEN_BAND = 8'd10;
  localparam logic [7:0] SPEC_OPEN_CURRENT = 8'd30;
  localparam logic [7:0] SPEC_STUCK_PERIODS = 8'd4;
  localparam logic [7:0] SPEC_OC_PERSIST = 8'd8;
  localparam logic [7:0] SPEC_OPEN_PERIODS = 8'd8;
  localparam duty_t SPEC_OPEN_DUTY = 12'd256;
  localparam int unsigned SPEC_OFF_WINDOW = 24;

  logic det_plant = 1'b0;
  real det_vout = 0.8;
  real det_on[NUM_CH];
  real det_amps[NUM_CH];
  int unsigned det_offset[NUM_CH];
  bit det_open[NUM_CH];
  bit det_short_high[NUM_CH];
  bit det_short_low[NUM_CH];
  bit det_cut[NUM_CH];
  bit det_blocked[NUM_CH];
  bit det_pulse[NUM_CH];
  bit det_low_off[NUM_CH];
  int unsigned det_skip_percent = 30;
  logic det_retire = 1'b0;
  int unsigned det_neg_cycles = 0;
  int unsigned det_oc_cycles = 0;
  int unsigned det_high_cycles = 0;

  // Off samples as the specification defines them, counted independently
  int unsigned det_quiet[NUM_CH];
  int unsigned det_off_samples[NUM_CH];
  int unsigned det_off_cycle[NUM_CH];

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      det_quiet[ch] = (pwm[ch] && pwm_en[ch]) ? 0 : det_quiet[ch] + 1;
      // Consecutive off samples
      if (isense_valid[ch]) begin
        if (det_quiet[ch] >= SPEC_OFF_WINDOW) begin
          det_off_samples[ch]++;
          det_off_cycle[ch] = cycle;
        end else begin
          det_off_samples[ch] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (det_plant) begin
      if (neg_limit != '0) det_neg_cycles++;
      if (oc_fast != '0) det_oc_cycles++;
      if ((pwm & pwm_en) != '0) det_high_cycles++;
    end
  end

  function automatic bit powered_role(input role_e value);
    return value inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED};
  endfunction

  // Pins and phase currents, one step per cycle
  always @(negedge clk) begin
    if (rst_n && det_plant) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int unsigned position;
        int unsigned on_whole;
        bit switching;
        bit emulation;
        bit powered;
        bit pulse_now;
        int drive;
        real high_part;
        real switch_v;
        real next;

        position = (cycle + PERIOD - det_offset[ch]) % PERIOD;
        powered = powered_role(role[ch]);
        switching = (role[ch] inside {ROLE_ACTIVE, ROLE_JOINING}) && seq_ctrl.run;
        emulation = seq_ctrl.diode_emul || pm_ctrl.skip_mode || (role[ch] == ROLE_JOINING);
        if (position == 0) begin
          det_cut[ch] = 1'b0;
          det_blocked[ch] = 1'b0;
          det_low_off[ch] = 1'b0;
          det_pulse[ch] = !pm_ctrl.skip_mode || ($urandom_range(99, 0) < det_skip_percent);
        end
        if (neg_limit[ch]) det_cut[ch] = 1'b1;
        if (oc_fast[ch] || trans_ctrl.blank) det_blocked[ch] = 1'b1;
        on_whole = (det_on[ch] <= 0.0) ? 0 : int'($ceil(det_on[ch]));
        pulse_now = det_pulse[ch] && !det_blocked[ch] && (on_whole > 0);
        high_part = 1.0;

        if (trans_ctrl.allon && seq_ctrl.run && (role[ch] inside {ROLE_ACTIVE, ROLE_JOINING, ROLE_SHED})) begin
          drive = 2;
        end else if (!switching || det_cut[ch]) begin
          drive = 0;
        end else if (position >= 1 && position <= DET_DEAD) begin
          drive = 0;
        end else if (pulse_now && position > DET_DEAD && position <= DET_DEAD + on_whole) begin
          drive = 2;
          if (position == DET_DEAD + on_whole) high_part = det_on[ch] - real'(on_whole - 1);
        end else if (pulse_now && position > DET_DEAD + on_whole &&
                     position <= 2 * DET_DEAD + on_whole) begin
          drive = 0;
        end else if (emulation && (det_low_off[ch] || det_amps[ch] <= 0.0)) begin
          det_low_off[ch] = 1'b1;
          drive = 0;
        end else begin
          drive = 1;
        end

        if (det_open[ch]) begin
          next = 0.0;
        end else begin
          if (det_short_high[ch] && powered) begin
            switch_v = DET_VIN;
          end else if (det_short_low[ch] && powered && drive != 2) begin
            switch_v = 0.0;
          end else if (drive == 2) begin
            switch_v = high_part * DET_VIN + (1.0 - high_part) *
                ((det_amps[ch] > 0.0) ? -DET_DIODE : det_vout);
          end else if (drive == 1) begin
            switch_v = 0.0;
          end else if (det_amps[ch] > 0.0) begin
            switch_v = -DET_DIODE;
          end else if (det_amps[ch] < 0.0) begin
            switch_v = DET_VIN + DET_DIODE;
          end else begin
            switch_v = det_vout;
          end
          next = det_amps[ch] + (switch_v - det_vout - det_amps[ch] * DET_OHM) * DET_A_PER_V;
          // Body diodes stop a freewheeling current at zero
          if (drive == 0 && !(powered && (det_short_high[ch] || det_short_low[ch])) &&
              (next * det_amps[ch] < 0.0)) begin
            next = 0.0;
          end
        end
        det_amps[ch] = next;
        current[ch] = next / 0.05;
        pwm[ch] = drive == 2;
        pwm_en[ch] = drive != 0;
        chan_duty[ch] = duty_t'(int'(det_on[ch] * 16.0));
      end
    end
  end

  // The testbench retires a channel in the cycle after its phase fault, as
  // the phase manager does
  always @(posedge clk) begin
    if (det_retire) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phase_fault[ch] && powered_role(role[ch])) role[ch] <= ROLE_RETIRED;
      end
    end
  end

  // Reference model of the detectors, written from the specification. At
  // each edge it takes the inputs of the cycle that ends there and the
  // registered history of the one before, and predicts the outputs of the
  // next cycle.
  typedef struct {
    bit seen;
    bit moved;
    bit away;
    bit all_near;
    bit all_pinned;
    bit all_over;
    bit high_seen;
    bit regular;
    bit overridden;
    bit override_seen;
    bit powered;
    bit duty_ok;
    bit active_all;
    bit extreme_seen;
    bit steady_all;
    int margin;
  } model_flags_t;

  model_flags_t model_flags[NUM_CH];
  int model_quiet[NUM_CH];
  bit model_off[NUM_CH];
  int model_x[NUM_CH];
  int model_x_prev[NUM_CH];
  int unsigned model_short[NUM_CH];
  int unsigned model_stuck[NUM_CH];
  int unsigned model_open[NUM_CH];
  bit model_pending[NUM_CH];
  bit model_pending_open[NUM_CH];
  bit model_pending_pinned[NUM_CH];
  bit model_since[NUM_CH];
  bit model_extreme_before[NUM_CH];
  bit model_pinned_run[NUM_CH];
  int unsigned model_rail_ticks = 0;
  int model_pending_value[NUM_CH];
  int unsigned model_settle = 0;

  // Inputs of the previous cycle
  bit prev_sample[NUM_CH];
  bit prev_high[NUM_CH];
  bit prev_active[NUM_CH];
  bit prev_powered[NUM_CH];
  bit prev_duty_ok[NUM_CH];
  bit prev_loaded[NUM_CH];
  bit prev_mode_ok;
  bit prev_base_ok;
  bit prev_override;
  bit prev_steady;
  bit prev_tick;

  // Expected outputs of the next cycle
  bit expect_fire[NUM_CH];
  fault_code_e expect_code[NUM_CH];
  logic [15:0] expect_value[NUM_CH];

  logic det_check = 1'b0;
  int unsigned det_fires[fault_code_e];
  int unsigned det_last_fire_cycle[NUM_CH];
  fault_code_e det_last_code[NUM_CH];
  logic [15:0] det_last_value[NUM_CH];

  function automatic model_flags_t flags_start();
    model_flags_t flags;
    flags = '{default: 0};
    flags.all_near = 1'b1;
    flags.all_pinned = 1'b1;
    flags.all_over = 1'b1;
    flags.regular = 1'b1;
    flags.overridden = 1'b1;
    flags.powered = 1'b1;
    flags.duty_ok = 1'b1;
    flags.active_all = 1'b1;
    flags.steady_all = 1'b1;
    return flags;
  endfunction

  function automatic logic [15:0] model_event_value(input int cause, input int sample);
    return {2'b00, 2'(cause), 12'(sample)};
  endfunction

  function automatic int last_of(input int unsigned count);
    return (count == 0) ? 0 : int'(count) - 1;
  endfunction

  task automatic model_reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      model_flags[ch] = flags_start();
      model_quiet[ch] = 0;
      model_off[ch] = 1'b0;
      model_x[ch] = 0;
      model_x_prev[ch] = 0;
      model_short[ch] = 0;
      model_stuck[ch] = 0;
      model_open[ch] = 0;
      model_pending[ch] = 1'b0;
      model_pending_open[ch] = 1'b0;
      model_pending_pinned[ch] = 1'b0;
      model_since[ch] = 1'b0;
      model_extreme_before[ch] = 1'b0;
      model_pinned_run[ch] = 1'b0;
      model_pending_value[ch] = 0;
      prev_sample[ch] = 1'b0;
      prev_high[ch] = 1'b0;
      prev_active[ch] = 1'b0;
      prev_powered[ch] = 1'b0;
      prev_duty_ok[ch] = 1'b0;
      prev_loaded[ch] = 1'b0;
      expect_fire[ch] = 1'b0;
    end
    prev_mode_ok = 1'b0;
    prev_base_ok = 1'b0;
    prev_override = 1'b0;
    prev_steady = 1'b0;
    prev_tick = 1'b0;
    model_settle = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_flags_t next_flags[NUM_CH];
      bit others_moved[NUM_CH];
      bit loaded_now[NUM_CH];
      bit rail_any;
      bit rail_all;
      bit rail;
      int neg_threshold;
      int oc_limit;
      bit high[NUM_CH];
      bit short_fire[NUM_CH];
      bit duty_fire[NUM_CH];
      int short_cause[NUM_CH];
      bit restart;
      bit judge;

      neg_threshold = -int'(cfg.neg_limit);
      oc_limit = int'(cfg.oc_phase_limit);

      // Standby and the takeover window: no sample is off and the short
      // counts clear, a sample short is judged from the cycle after the
      // takeover and every other verdict from the second period tick after it
      restart = xs_ctrl.standby || xs_ctrl.takeover;
      judge = !restart && model_settle == 0;

      // Other phases loaded: the margins, held at this edge, of the other
      // channels ACTIVE in this cycle add up to 0 or more, and one of them
      // has a sample
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int sum;
        bit any_seen;
        sum = 0;
        any_seen = 1'b0;
        for (int other = 0; other < NUM_CH; other++) begin
          if (other != ch && role[other] == ROLE_ACTIVE) begin
            sum += model_flags[other].margin;
            if (model_flags[other].seen) any_seen = 1'b1;
          end
        end
        loaded_now[ch] = (sum >= 0) && any_seen;
      end
      for (int ch = 0; ch < NUM_CH; ch++) high[ch] = pwm[ch] && pwm_en[ch];

      // Flags and short counts from the previous cycle's inputs
      for (int ch = 0; ch < NUM_CH; ch++) begin
        int x;
        int x_prev;
        int step;
        bit near;
        bit pinned;
        bit over;
        bit rise;
        bit negative;

        x = model_x[ch];
        x_prev = model_x_prev[ch];
        step = x - x_prev;
        near = ((x < 0) ? -x : x) <= int'(cfg.open_band);
        pinned = (x == 511) || (x == -512) || (x < neg_threshold);
        over = (x > oc_limit) && (x != 511);
        rise = model_off[ch] && ((x == 511) ? (model_short[ch] != 0) :
            ((x >= int'(cfg.short_rise)) && (step >= int'(cfg.short_rise))));
        negative = (x < neg_threshold) && (x_prev < neg_threshold) && (x < x_prev) &&
            (x != -512);

        next_flags[ch] = model_flags[ch];
        if (prev_sample[ch]) begin
          next_flags[ch].seen = 1'b1;
          if (step > int'(cfg.stuck_band) || -step > int'(cfg.stuck_band)) begin
            next_flags[ch].moved = 1'b1;
          end
          if (!near) next_flags[ch].away = 1'b1;
          next_flags[ch].all_near &= near;
          next_flags[ch].all_pinned &= pinned;
          next_flags[ch].all_over &= over;
          if (pinned || x > oc_limit) next_flags[ch].extreme_seen = 1'b1;
          next_flags[ch].margin += x - int'(cfg.open_current);
        end
        next_flags[ch].high_seen |= prev_high[ch];
        next_flags[ch].regular &= prev_active[ch] && prev_mode_ok;
        next_flags[ch].overridden &= prev_active[ch] && prev_base_ok;
        next_flags[ch].override_seen |= prev_override;
        next_flags[ch].powered &= prev_powered[ch];
        next_flags[ch].duty_ok &= prev_duty_ok[ch];
        next_flags[ch].active_all &= prev_active[ch];
        next_flags[ch].steady_all &= prev_steady;

        short_fire[ch] = 1'b0;
        short_cause[ch] = rise ? 0 : 1;
        if (prev_sample[ch]) begin
          if (!cfg.short_en || !prev_powered[ch]) begin
            model_short[ch] = 0;
          end else if (!(rise || negative)) begin
            if (model_off[ch]) model_short[ch] = 0;
          end else if (int'(model_short[ch]) >= last_of(cfg.short_count)) begin
            model_short[ch] = 0;
            short_fire[ch] = 1'b1;
          end else begin
            model_short[ch]++;
          end
        end
        if (restart) model_short[ch] = 0;
      end

      for (int ch = 0; ch < NUM_CH; ch++) begin
        others_moved[ch] = 1'b0;
        for (int other = 0; other < NUM_CH; other++) begin
          if (other != ch && next_flags[other].regular && next_flags[other].moved) begin
            others_moved[ch] = 1'b1;
          end
        end
      end

      // Rail overcurrent: every channel ACTIVE all period had an extreme
      // sample in it or in the period before
      rail_any = 1'b0;
      rail_all = 1'b1;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (next_flags[ch].active_all) begin
          rail_any = 1'b1;
          if (!next_flags[ch].extreme_seen && !model_extreme_before[ch]) rail_all = 1'b0;
        end
      end
      rail = rail_any && rail_all;

      // Period verdicts, releases and the expected pulses
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit frozen;
        bit pinned;
        bit open;
        bit min_duty;
        bit stuck_now;
        bit open_now;
        bit release_now;
        bit powered;
        bit protection;
        bit held;
        bit pinned_run_before;

        powered = powered_role(role[ch]);
        stuck_now = 1'b0;
        open_now = 1'b0;
        duty_fire[ch] = 1'b0;
        expect_fire[ch] = 1'b0;
        expect_code[ch] = FLT_NONE;
        expect_value[ch] = '0;

        if (prev_tick) begin
          model_flags_t flags;
          flags = next_flags[ch];
          frozen = flags.regular && flags.high_seen && flags.seen && !flags.moved &&
              flags.away && others_moved[ch];
          protection = rail || !flags.steady_all;
          if (ch == 0 && rail) model_rail_ticks++;
          // A running pinned count goes on through a rail overcurrent
          pinned = flags.powered && flags.seen && flags.all_pinned && flags.steady_all &&
              (!rail || model_pinned_run[ch]);
          open = flags.regular && flags.high_seen && flags.duty_ok && flags.seen &&
              flags.all_near && prev_loaded[ch];
          min_duty = flags.powered && flags.seen && flags.all_over && !flags.high_seen;
          duty_fire[ch] = cfg.short_en && min_duty && !protection;
          // Overridden: regular but for the transient path, which holds both counts
          held = flags.overridden && flags.override_seen;
          pinned_run_before = model_pinned_run[ch];
          model_pinned_run[ch] = 1'b0;
          if (model_pending[ch] || !cfg.stuck_en) begin
            model_stuck[ch] = 0;
          end else if (!(frozen || pinned)) begin
            if (held) model_pinned_run[ch] = pinned_run_before;
            else model_stuck[ch] = 0;
          end else if (int'(model_stuck[ch]) >= last_of(cfg.stuck_periods)) begin
            model_stuck[ch] = 0;
            stuck_now = 1'b1;
          end else begin
            model_stuck[ch]++;
            model_pinned_run[ch] = pinned;
          end
          if (model_pending[ch] || !cfg.open_en) begin
            model_open[ch] = 0;
          end else if (!open) begin
            if (!held) model_open[ch] = 0;
          end else if (int'(model_open[ch]) >= last_of(cfg.open_periods)) begin
            model_open[ch] = 0;
            open_now = 1'b1;
          end else begin
            model_open[ch]++;
          end
          model_flags[ch] = flags_start();
          model_extreme_before[ch] = flags.extreme_seen;
        end else begin
          model_flags[ch] = next_flags[ch];
        end

        release_now = model_pending[ch] && powered && !high[ch] &&
            (prev_high[ch] || (period_tick && !model_since[ch]));
        if (model_pending[ch]) model_since[ch] |= high[ch];

        if (powered && !restart && (judge || short_fire[ch])) begin
          if (short_fire[ch]) begin
            expect_fire[ch] = 1'b1;
            expect_code[ch] = FLT_SHORT;
            expect_value[ch] = model_event_value(short_cause[ch], model_x[ch]);
          end else if (duty_fire[ch]) begin
            expect_fire[ch] = 1'b1;
            expect_code[ch] = FLT_SHORT;
            expect_value[ch] = model_event_value(2, model_x[ch]);
          end else if (release_now) begin
            expect_fire[ch] = 1'b1;
            expect_code[ch] = model_pending_open[ch] ? FLT_OPEN : FLT_STUCK;
            expect_value[ch] = model_event_value(model_pending_pinned[ch] ? 1 : 0,
                                                 model_pending_value[ch]);
          end
        end
        if (release_now) model_pending[ch] = 1'b0;
        if (stuck_now || open_now) begin
          model_pending[ch] = 1'b1;
          model_pending_open[ch] = !stuck_now;
          model_pending_pinned[ch] = stuck_now && !frozen;
          model_since[ch] = 1'b0;
          model_pending_value[ch] = model_x[ch];
        end
        if (!prev_powered[ch]) begin
          model_short[ch] = 0;
          model_stuck[ch] = 0;
          model_open[ch] = 0;
          model_pending[ch] = 1'b0;
          model_extreme_before[ch] = 1'b0;
          model_pinned_run[ch] = 1'b0;
        end
      end

      // History for the next edge
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (isense_valid[ch]) begin
          model_off[ch] = !high[ch] && !restart && (model_quiet[ch] + 1 >= SPEC_OFF_WINDOW);
          model_x_prev[ch] = model_x[ch];
          model_x[ch] = int'($signed(isense[ch]));
        end
        model_quiet[ch] = (high[ch] || restart) ? 0 :
            ((model_quiet[ch] >= 31) ? 31 : model_quiet[ch] + 1);
        prev_sample[ch] = isense_valid[ch];
        prev_high[ch] = high[ch];
        prev_active[ch] = role[ch] == ROLE_ACTIVE;
        prev_powered[ch] = powered_role(role[ch]);
        prev_duty_ok[ch] = chan_duty[ch] >= cfg.open_duty;
      end
      prev_steady = seq_ctrl.run && !seq_ctrl.diode_emul;
      prev_mode_ok = seq_ctrl.run && !seq_ctrl.diode_emul && !pm_ctrl.skip_mode &&
          !trans_ctrl.allon && !trans_ctrl.blank;
      prev_base_ok = seq_ctrl.run && !seq_ctrl.diode_emul && !pm_ctrl.skip_mode;
      prev_override = trans_ctrl.allon || trans_ctrl.blank;
      prev_tick = period_tick;
      for (int ch = 0; ch < NUM_CH; ch++) prev_loaded[ch] = loaded_now[ch];
      if (xs_ctrl.takeover) model_settle = 2;
      else if (period_tick && model_settle != 0) model_settle--;
    end
  end

  // Detector outputs against the model, every cycle
  always @(negedge clk) begin
    if (rst_n && det_check) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        bit detector_event;
        detector_event = prot_event[ch].valid &&
            (prot_event[ch].code inside {FLT_STUCK, FLT_OPEN, FLT_SHORT});
        if (phase_fault[ch] !== expect_fire[ch] || detector_event !== expect_fire[ch]) begin
          fail($sformatf("channel %0d: fault %b event %p, model expects %b %s %h", ch,
                         phase_fault[ch], prot_event[ch], expect_fire[ch],
                         expect_code[ch].name(), expect_value[ch]));
        end else if (expect_fire[ch] && (prot_event[ch].code !== expect_code[ch] ||
                                         prot_event[ch].value !== expect_value[ch] ||
                                         prot_event[ch].channel !== 4'(ch))) begin
          fail($sformatf("channel %0d: event %p, model expects %s %h", ch, prot_event[ch],
                         expect_code[ch].name(), expect_value[ch]));
        end
        if (detector_event) begin
          det_fires[prot_event[ch].code]++;
          det_last_fire_cycle[ch] = cycle;
          det_last_code[ch] = prot_event[ch].code;
          det_last_value[ch] = prot_event[ch].value;
        end
      end
    end
  end

  // Scenario helpers
  function automatic int unsigned active_channels();
    return (NUM_CH == SMALL_NUM_CH) ? 3 : 6;
  endfunction

  function automatic int unsigned detector_events();
    int unsigned total;
    total = 0;
    foreach (det_fires[code]) total += det_fires[code];
    return total;
  endfunction

  // On-time for a phase current, ideal buck with the plant's resistance
  function automatic real on_time(input real amps, input real vout);
    return (vout + amps * DET_OHM) / DET_VIN * real'(PERIOD);
  endfunction

  task automatic det_setup();
    set_defaults();
    cfg.oc_persist = 8'd255;
    cfg.short_en = 1'b1;
    cfg.open_en = 1'b1;
    cfg.stuck_en = 1'b1;
    cfg.short_rise = SPEC_SHORT_RISE;
    cfg.short_count = SPEC_SHORT_COUNT;
    cfg.stuck_band = SPEC_STUCK_BAND;
    cfg.stuck_periods = SPEC_STUCK_PERIODS;
    cfg.open_band = SPEC_OPEN_BAND;
    cfg.open_current = SPEC_OPEN_CURRENT;
    cfg.open_duty = SPEC_OPEN_DUTY;
    cfg.open_periods = SPEC_OPEN_PERIODS;
    seq_ctrl.run = 1'b1;
    det_vout = 0.8;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      role[ch] = (ch < active_channels()) ? ROLE_ACTIVE : ROLE_SPARE;
      det_offset[ch] = ch * PERIOD / active_channels();
      det_on[ch] = on_time(4.0, det_vout);
      det_amps[ch] = (ch < active_channels()) ? 4.0 : 0.0;
      det_open[ch] = 1'b0;
      det_short_high[ch] = 1'b0;
      det_short_low[ch] = 1'b0;
      det_pulse[ch] = 1'b1;
    end
    det_plant = 1'b1;
    det_check = 1'b1;
    det_retire = 1'b1;
    noise_lsb = 1.0;
  endtask

  // Mean phase current of the ACTIVE channels over one period, taken every
  // cycle
  task automatic det_mean_current(output real mean);
    real sum;
    int unsigned count;
    sum = 0.0;
    count = 0;
    repeat (PERIOD) begin
      step();
      for (int k = 0; k < NUM_CH; k++) begin
        if (role[k] == ROLE_ACTIVE) begin
          sum += det_amps[k];
          count++;
        end
      end
    end
    mean = sum / real'(count);
  endtask

  task automatic set_load(input real amps_per_phase);
    for (int ch = 0; ch < NUM_CH; ch++) det_on[ch] = on_time(amps_per_phase, det_vout);
  endtask

  task automatic expect_quiet(input string mode);
    if (detector_events() != 0 || phase_fault != '0) begin
      fail($sformatf("%s: %0d detector events on healthy phases", mode, detector_events()));
      det_fires.delete();
    end
  endtask

  // Healthy phases through every mode of the specification's table
  task automatic test_detect_modes();
    int unsigned last;
    det_setup();
    last = active_channels() - 1;

    // Linear, all phases at 4 A
    wait_tick(30);
    expect_quiet("linear");

    // Light load in CCM, the other phases below open_current
    set_load(0.3);
    wait_tick(30);
    expect_quiet("light load");
    set_load(4.0);
    wait_tick(20);

    // Shedding and adding in mid-period
    wait_cycle_in_period(37);
    role[last] = ROLE_SHED;
    wait_tick(20);
    expect_quiet("shed");
    wait_cycle_in_period(101);
    role[last] = ROLE_ACTIVE;
    wait_tick(20);
    expect_quiet("add");

    // Transient all-on, then blanking, at random points of the period
    det_oc_cycles = 0;
    for (int n = 0; n < 6; n++) begin
      role[last] = (n % 2 == 0) ? ROLE_SHED : ROLE_ACTIVE;
      wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
      trans_ctrl.allon = 1'b1;
      step(30 + $urandom_range(20, 0));
      trans_ctrl.allon = 1'b0;
      trans_ctrl.blank = 1'b1;
      step(40 + $urandom_range(40, 0));
      trans_ctrl.blank = 1'b0;
      wait_tick(12);
    end
    role[last] = ROLE_ACTIVE;
    wait_tick(10);
    expect_quiet("all-on and blanking");
    if (det_oc_cycles == 0) fail("all-on never reached the overcurrent limit");

    // Pulse skipping, one phase in diode emulation, the rest SHED
    for (int ch = 1; ch < active_channels(); ch++) role[ch] = ROLE_SHED;
    pm_ctrl.skip_mode = 1'b1;
    det_on[0] = 24.0;
    wait_tick(60);
    expect_quiet("pulse skipping");
    pm_ctrl.skip_mode = 1'b0;
    for (int ch = 1; ch < active_channels(); ch++) role[ch] = ROLE_ACTIVE;
    set_load(4.0);
    wait_tick(20);

    // A spare wakes and joins on the join ramp in diode emulation
    role[NUM_CH-1] = ROLE_WAKING;
    det_offset[NUM_CH-1] = PERIOD / 2 + 5;
    wait_tick(10);
    role[NUM_CH-1] = ROLE_JOINING;
    det_on[NUM_CH-1] = on_time(0.0, det_vout);
    for (int n = 0; n < 20; n++) begin
      wait_tick();
      det_on[NUM_CH-1] += (on_time(4.0, det_vout) - on_time(0.0, det_vout)) / 20.0;
    end
    role[NUM_CH-1] = ROLE_ACTIVE;
    wait_tick(20);
    expect_quiet("waking and joining");
    role[NUM_CH-1] = ROLE_SPARE;
    det_on[NUM_CH-1] = on_time(4.0, det_vout);
    wait_tick(10);

    // HICCUP: run low, every phase tri-stated, then a restart
    seq_ctrl.run = 1'b0;
    wait_tick(2);
    det_high_cycles = 0;
    wait_tick(13);
    expect_quiet("hiccup");
    if (det_high_cycles != 0) fail("a phase switched with run low");

    // Up-ramp in diode emulation from 0.1 V, a pre-biased start below target
    seq_ctrl.run = 1'b1;
    seq_ctrl.diode_emul = 1'b1;
    for (int n = 0; n <= 70; n++) begin
      det_vout = 0.1 + 0.01 * n;
      set_load(0.5 + 3.5 * n / 70.0);
      wait_tick();
    end
    seq_ctrl.diode_emul = 1'b0;
    wait_tick(20);
    expect_quiet("diode emulation up-ramp");

    // Pre-biased start above target: CCM down-ramp at a low duty, so the
    // phases sink current into the negative limit
    det_vout = 0.9;
    for (int ch = 0; ch < NUM_CH; ch++) det_on[ch] = 20.0;
    det_neg_cycles = 0;
    wait_tick(40);
    expect_quiet("pre-bias above target");
    if (det_neg_cycles == 0) fail("pre-bias start never reached the negative limit");
    det_vout = 0.8;
    set_load(4.0);
    wait_tick(30);

    // Soft stop: the output falls to zero, the load is resistive and the
    // duty follows until it is below a minimum pulse
    for (int n = 0; n <= 80; n++) begin
      det_vout = 0.8 * (80 - n) / 80.0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        det_on[ch] = on_time(4.0 * det_vout / 0.8 + 0.2 * ch, det_vout);
        if (det_on[ch] < real'(DET_MIN_ON)) det_on[ch] = 0.0;
      end
      wait_tick();
    end
    seq_ctrl.run = 1'b0;
    wait_tick(10);
    expect_quiet("soft stop");

    // Retired, off and spare channels beside a running rail
    seq_ctrl.run = 1'b1;
    det_vout = 0.8;
    set_load(4.0);
    role[0] = ROLE_RETIRED;
    role[NUM_CH-1] = ROLE_OFF;
    wait_tick(30);
    expect_quiet("retired, off and spare");
  endtask

  // Start a fault in channel k at a random point and return the start cycle
  task automatic start_fault(input int unsigned ch, input string kind, output int unsigned start);
    wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
    start = cycle;
    case (kind)
      "short_high": det_short_high[ch] = 1'b1;
      "short_low": det_short_low[ch] = 1'b1;
      "open": det_open[ch] = 1'b1;
      "stuck": begin
        // A value near zero would be an open phase, and one over the limit
        // would block every pulse
        while (!isense_valid[ch] || $signed(isense[ch]) <= 2 * int'(SPEC_OPEN_BAND) ||
               $signed(isense[ch]) >= int'(cfg.oc_phase_limit)) begin
          step();
        end
        start = cycle;
        force_sample[ch] = int'($signed(isense[ch]));
        force_en[ch] = 1'b1;
      end
      default: fail({"unknown fault ", kind});
    endcase
  endtask

  task automatic clear_faults();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      det_open[ch] = 1'b0;
      det_short_high[ch] = 1'b0;
      det_short_low[ch] = 1'b0;
      force_en[ch] = 1'b0;
      if (role[ch] == ROLE_RETIRED) begin
        role[ch] = ROLE_ACTIVE;
        det_amps[ch] = 4.0;
      end
    end
    det_fires.delete();
  endtask

  // One fault: the detector must fire with its code within the bound, the
  // model having checked the exact cycle and value
  // An all-on and then a blank during a detection, from det_override_at
  // cycles after the fault's start for det_override_len cycles; 0 is none
  int unsigned det_override_at = 0;
  int unsigned det_override_len = 0;

  task automatic expect_detection(input int unsigned ch, input string kind,
                                  input fault_code_e code, input int unsigned bound_cycles);
    int unsigned start;
    int unsigned waited;
    int unsigned second_off;
    string trace[$];
    det_fires.delete();
    start_fault(ch, kind, start);
    second_off = 0;
    waited = 0;
    while (role[ch] != ROLE_RETIRED && waited < bound_cycles + 2 * PERIOD) begin
      // Off samples count from one whole sample interval after the start
      if (waited == SAMPLE_CYCLES) det_off_samples[ch] = 0;
      if (waited > SAMPLE_CYCLES && det_off_samples[ch] == 2 && second_off == 0) begin
        second_off = det_off_cycle[ch];
      end
      if (isense_valid[ch]) begin
        trace.push_back($sformatf("cycle %0d sample %0d quiet %0d", cycle - 1,
                                  $signed(isense[ch]), det_quiet[ch]));
      end
      if (det_override_len != 0) begin
        if (waited == det_override_at) trans_ctrl.allon = 1'b1;
        if (waited == det_override_at + det_override_len / 2) begin
          trans_ctrl.allon = 1'b0;
          trans_ctrl.blank = 1'b1;
        end
        if (waited == det_override_at + det_override_len) trans_ctrl.blank = 1'b0;
      end
      step();
      waited++;
    end
    // A shorted high side is decided by the second of two consecutive off
    // samples taken a whole sample interval after the start, and pulses two
    // cycles after it
    if (kind == "short_high" && role[ch] == ROLE_RETIRED && second_off != 0 &&
        det_last_fire_cycle[ch] > second_off + 2) begin
      fail($sformatf("short on channel %0d: fault in cycle %0d, second off sample in %0d", ch,
                     det_last_fire_cycle[ch], second_off));
      foreach (trace[i]) $display("  %s", trace[i]);
    end
    if (role[ch] != ROLE_RETIRED) begin
      fail($sformatf("%s on channel %0d not detected in %0d cycles", kind, ch, waited));
    end else begin
      // The pulse came one cycle before the role change
      if (det_last_fire_cycle[ch] - start > bound_cycles) begin
        fail($sformatf("%s on channel %0d detected after %0d cycles, bound %0d", kind, ch,
                       det_last_fire_cycle[ch] - start, bound_cycles));
      end
      if (det_last_code[ch] != code) begin
        fail($sformatf("%s on channel %0d raised %s", kind, ch, det_last_code[ch].name()));
      end
      if (detector_events() != 1) begin
        fail($sformatf("%s on channel %0d: %0d detector events", kind, ch, detector_events()));
      end
      $display("%s on channel %0d: %s after %0d cycles, value %h", kind, ch,
               det_last_code[ch].name(), det_last_fire_cycle[ch] - start, det_last_value[ch]);
    end
    step(4);
    clear_faults();
    wait_tick(12);
    expect_quiet({"after ", kind});
  endtask

  // A takeover that wakes a shorted phase. The short is judged inside the
  // window that still holds the period verdicts, so the channel must be
  // RETIRED within the bound of the specification, well before the second
  // period tick after the takeover.
  localparam int unsigned SPEC_TAKEOVER_SHORT_CYCLES = 58;

  task automatic test_detect_takeover();
    int unsigned ch;
    int unsigned waited;
    det_setup();
    wait_tick(20);
    ch = NUM_CH - 1;

    // Standby
    xs_ctrl.standby = 1'b1;
    wait_tick(4);
    expect_quiet("standby");

    // Takeover, and the spare wakes shorted in the next cycle
    det_fires.delete();
    det_short_high[ch] = 1'b1;
    xs_ctrl.takeover = 1'b1;
    step();
    xs_ctrl = '0;
    role[ch] = ROLE_WAKING;
    waited = 1;
    while (role[ch] != ROLE_RETIRED && waited < 2 * PERIOD) begin
      step();
      waited++;
    end
    if (role[ch] != ROLE_RETIRED) begin
      fail($sformatf("short on channel %0d not retired within %0d cycles of the takeover", ch,
                     waited));
    end else begin
      if (waited > SPEC_TAKEOVER_SHORT_CYCLES) begin
        fail($sformatf("short on channel %0d retired %0d cycles after the takeover, bound %0d", ch,
                       waited, SPEC_TAKEOVER_SHORT_CYCLES));
      end
      if (det_last_code[ch] != FLT_SHORT || detector_events() != 1) begin
        fail($sformatf("short on channel %0d raised %s, %0d detector events", ch,
                       det_last_code[ch].name(), detector_events()));
      end
      $display("short after the takeover on channel %0d: retired after %0d cycles", ch, waited);
    end

    det_short_high[ch] = 1'b0;
    role[ch] = ROLE_SPARE;
    det_fires.delete();
    wait_tick(12);
    expect_quiet("after the takeover");
  endtask

  // Each fault kind on several channels and loads
  task automatic test_detect_faults();
    int unsigned period_bound;
    int unsigned stuck_bound;
    int unsigned open_bound;
    det_setup();
    wait_tick(20);

    // A stuck or open count completes at the tick ending the count's last
    // period, then waits at most one more period for the release, and the
    // fault may start just after a tick
    stuck_bound = (int'(SPEC_STUCK_PERIODS) + 2) * PERIOD + 4;
    open_bound = (int'(SPEC_OPEN_PERIODS) + 2) * PERIOD + 4;
    period_bound = 120;

    for (int n = 0; n < 3; n++) begin
      int unsigned ch;
      real amps;
      ch = $urandom_range(active_channels() - 1, 0);
      amps = (n == 0) ? 3.0 : (n == 1) ? 8.0 : 12.0;
      set_load(amps);
      for (int k = 0; k < NUM_CH; k++) if (role[k] == ROLE_ACTIVE) det_amps[k] = amps;
      wait_tick(15);
      expect_detection(ch, "short_high", FLT_SHORT, period_bound);
      expect_detection((ch + 1) % active_channels(), "stuck", FLT_STUCK, stuck_bound);
      expect_detection((ch + 2) % active_channels(), "open", FLT_OPEN, open_bound);
    end

    // A shorted low side shows once the phases sink current into the
    // negative limit, as in a pre-biased start above target
    det_vout = 0.9;
    for (int ch = 0; ch < NUM_CH; ch++) det_on[ch] = 20.0;
    wait_tick(10);
    expect_detection(1, "short_low", FLT_SHORT, 3 * PERIOD);
    det_vout = 0.8;
    set_load(4.0);
    wait_tick(20);

    // A short of a SHED and of a WAKING channel, which do not switch
    role[active_channels()-1] = ROLE_SHED;
    wait_tick(5);
    expect_detection(active_channels() - 1, "short_high", FLT_SHORT, 3 * SAMPLE_CYCLES + 2);
    role[NUM_CH-1] = ROLE_WAKING;
    wait_tick(5);
    expect_detection(NUM_CH - 1, "short_high", FLT_SHORT, 3 * SAMPLE_CYCLES + 2);
    role[NUM_CH-1] = ROLE_SPARE;

    // Disabled detectors stay silent
    cfg.short_en = 1'b0;
    cfg.stuck_en = 1'b0;
    cfg.open_en  = 1'b0;
    det_retire   = 1'b0;
    det_open[1]  = 1'b1;
    force_sample[0] = 300;
    force_en[0] = 1'b1;
    wait_tick(20);
    expect_quiet("detectors disabled");
    det_open[1] = 1'b0;
    force_en[0] = 1'b0;
  endtask

  // A stuck sensor and an open phase whose counts an all-on and a blank
  // interrupt. The override touches at most two periods, which the counts
  // hold through, so the retirement comes no later than the plain bound plus
  // two periods. A count that restarted would miss that bound.
  task automatic test_detect_override();
    int unsigned stuck_bound;
    int unsigned open_bound;
    det_setup();
    set_load(6.0);
    for (int k = 0; k < NUM_CH; k++) if (role[k] == ROLE_ACTIVE) det_amps[k] = 6.0;
    wait_tick(20);
    det_override_len = 80;
    stuck_bound = (int'(SPEC_STUCK_PERIODS) + 2 + 2) * PERIOD + 4;
    det_override_at = 3 * PERIOD;
    expect_detection(1, "stuck", FLT_STUCK, stuck_bound);
    open_bound = (int'(SPEC_OPEN_PERIODS) + 2 + 2) * PERIOD + 4;
    det_override_at = 6 * PERIOD;
    expect_detection(2, "open", FLT_OPEN, open_bound);
    det_override_len = 0;
  endtask

  // A sensor frozen while the rail runs in diode emulation. Such a period is
  // not regular, so the stuck count clears at every tick and nothing fires.
  // Once diode emulation ends the same sensor must be found within the plain
  // bound, which shows that the frozen value was one the detector can see.
  task automatic test_detect_diode_frozen();
    int unsigned start;
    int unsigned stuck_bound;
    int unsigned waited;
    det_setup();
    set_load(4.0);
    wait_tick(20);

    seq_ctrl.diode_emul = 1'b1;
    wait_tick(2);
    det_fires.delete();
    start_fault(1, "stuck", start);
    wait_tick(4 * int'(SPEC_STUCK_PERIODS) + 4);
    if (role[1] == ROLE_RETIRED || detector_events() != 0 || phase_fault != '0) begin
      fail($sformatf("frozen sensor in diode emulation: %0d detector events, role %s",
                     detector_events(), role[1].name()));
    end

    seq_ctrl.diode_emul = 1'b0;
    start = cycle;
    stuck_bound = (int'(SPEC_STUCK_PERIODS) + 2) * PERIOD + 4;
    waited = 0;
    while (role[1] != ROLE_RETIRED && waited < stuck_bound + 2 * PERIOD) begin
      step();
      waited++;
    end
    if (role[1] != ROLE_RETIRED) begin
      fail($sformatf("frozen sensor not found %0d cycles after diode emulation ended", waited));
    end else if (det_last_code[1] != FLT_STUCK) begin
      fail($sformatf("frozen sensor raised %s", det_last_code[1].name()));
    end else begin
      $display("frozen sensor found %0d cycles after diode emulation ended",
               det_last_fire_cycle[1] - start);
    end
    step(4);
    clear_faults();
    wait_tick(12);
    expect_quiet("after diode emulation");
  endtask

  // An open phase at the lightest specified load, 12 A in the large build,
  // where the five phases left carry 1.2 times the reset open_current. The
  // plant's phases cannot run that low in CCM, because the leading dead time
  // with a negative valley pushes the current back up, so we keep the ratio
  // and raise open_current instead. At that margin the others' average at the
  // tick dips below open_current with the ripple, their mean over a period
  // does not.
  task automatic test_detect_open_light();
    int unsigned open_bound;
    real mean;
    det_setup();
    set_load(2.4);
    for (int k = 0; k < NUM_CH; k++) if (role[k] == ROLE_ACTIVE) det_amps[k] = 2.4;
    wait_tick(60);
    det_mean_current(mean);
    cfg.open_current = 8'(int'($floor(mean / 0.05 / 1.2)));
    $display("open at light load: %0.3f A per phase, open_current %0d", mean, cfg.open_current);
    wait_tick(2);
    open_bound = (int'(SPEC_OPEN_PERIODS) + 2) * PERIOD + 4;
    for (int ch = 0; ch < active_channels(); ch++) begin
      expect_detection(ch, "open", FLT_OPEN, open_bound);
    end
  endtask

  // Sensors pinned at full scale and below the negative limit, and the
  // overcurrent at minimum duty
  task automatic test_detect_pinned();
    int values[3] = '{511, -512, -300};
    det_setup();
    wait_tick(20);
    foreach (values[i]) begin
      int unsigned start;
      int unsigned ch;
      ch = i % active_channels();
      det_fires.delete();
      wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
      start = cycle;
      force_sample[ch] = values[i];
      force_en[ch] = 1'b1;
      while (role[ch] != ROLE_RETIRED && cycle - start < 10 * PERIOD) step();
      if (role[ch] != ROLE_RETIRED || det_last_code[ch] != FLT_STUCK ||
          det_last_value[ch][13:12] != 2'd1) begin
        fail($sformatf("sensor pinned at %0d on channel %0d: code %s value %h", values[i], ch,
                       det_last_code[ch].name(), det_last_value[ch]));
      end else if (cycle - start > (int'(SPEC_STUCK_PERIODS) + 2) * PERIOD + 4) begin
        fail($sformatf("sensor pinned at %0d retired after %0d cycles", values[i], cycle - start));
      end
      step(4);
      clear_faults();
      wait_tick(12);
    end

    // Current held above the limit with no pulse in a whole period
    begin
      int unsigned start;
      det_fires.delete();
      wait_cycle_in_period(PERIOD - 30);
      start = cycle;
      for (int n = 0; n < 3 * PERIOD && role[1] != ROLE_RETIRED; n++) begin
        force_sample[1] = 300 + n / SAMPLE_CYCLES;
        force_en[1] = 1'b1;
        step();
      end
      if (role[1] != ROLE_RETIRED || det_last_code[1] != FLT_SHORT ||
          det_last_value[1][13:12] != 2'd2) begin
        fail($sformatf("overcurrent at minimum duty: code %s value %h",
                       det_last_code[1].name(), det_last_value[1]));
      end
      step(4);
      clear_faults();
      wait_tick(12);
    end
    expect_quiet("after the pinned sensors");
  endtask

  // One upset in a copy of the voted detector state changes no output
  task automatic expect_reported(input string name);
    bit reported;
    reported = 1'b0;
    repeat (3) begin
      reported |= tmr_err;
      step();
    end
    if (!reported) fail({name, " upset not reported"});
  endtask

  // Flips one bit of a register after a falling edge and releases it before
  // the rising one, so the flipped value stays until the register is next
  // written
`define DET_FLIP(PATH, BIT) \
  begin \
    @(negedge clk); \
    det_flipped = 1024'(PATH) ^ (1024'(1) << (BIT)); \
    force PATH = det_flipped; \
    #3 release PATH; \
  end

  logic [1023:0] det_flipped;

  task automatic test_detect_upset();
    int unsigned width;
    det_setup();
    wait_tick(10);
    @(posedge clk);
    #2;
    force dut.u_detect.g_chan[0].u_count.copy1_q = '1;
    @(posedge clk);
    #2;
    release dut.u_detect.g_chan[0].u_count.copy1_q;
    expect_reported("detector state");
    wait_tick(20);
    expect_quiet("detector upset");

    // Voted strobes, one bit of one copy at a time
    width = $bits(dut.u_detect.u_strobe.copy0_q);
    for (int n = 0; n < 4 * int'(width); n++) begin
      wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
      case (n % 3)
        0: `DET_FLIP(dut.u_detect.u_strobe.copy0_q, n % width)
        1: `DET_FLIP(dut.u_detect.u_strobe.copy1_q, n % width)
        default: `DET_FLIP(dut.u_detect.u_strobe.copy2_q, n % width)
      endcase
      expect_reported($sformatf("strobe bit %0d", n % width));
    end
    wait_tick(4);
    expect_quiet("strobe upsets");

    // Plain registers, every bit of every channel at a random point of the
    // period, on a healthy rail
    for (int n = 0; n < NUM_CH * (ISENSE_W + 1); n++) begin
      int unsigned ch;
      int unsigned bit_index;
      ch = n % NUM_CH;
      bit_index = n / NUM_CH;
      if (bit_index < ISENSE_W) begin
        wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
        `DET_FLIP(dut.u_detect.sample_value_q, ch * ISENSE_W + bit_index)
        step($urandom_range(40, 1));
        `DET_FLIP(dut.u_detect.previous_value_q, ch * ISENSE_W + bit_index)
        step($urandom_range(40, 1));
        `DET_FLIP(dut.u_detect.u_pending_value.copy0_q, ch * ISENSE_W + bit_index)
      end
      wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
      `DET_FLIP(dut.u_detect.margin_step_q, ch * (ISENSE_W + 1) + bit_index)
      step($urandom_range(40, 1));
      `DET_FLIP(dut.u_detect.high_q, ch)
      step($urandom_range(40, 1));
      `DET_FLIP(dut.u_detect.duty_ok_q, ch)
      step($urandom_range(40, 1));
      `DET_FLIP(dut.u_detect.u_pending_value.copy2_q, ch * ISENSE_W + (bit_index % ISENSE_W))
    end
    wait_tick(4);
    expect_quiet("plain register upsets");
  endtask

`undef DET_FLIP

  // Output shorts that drive every ACTIVE phase into the limit together. This
  // is a rail fault for protection, so no phase may be retired.
  task automatic rail_short(input string name, input logic [9:0] limit);
    int peak[NUM_CH];
    det_oc_cycles = 0;
    cfg.oc_phase_limit = limit;
    det_vout = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) peak[ch] = -512;
    for (int n = 0; n < 8 * int'(SPEC_STUCK_PERIODS) * PERIOD; n++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (isense_valid[ch] && $signed(isense[ch]) > peak[ch]) peak[ch] = $signed(isense[ch]);
      end
      step();
    end
    expect_quiet(name);
    if (limit < 10'd511 && det_oc_cycles == 0) fail({name, ": the limit never acted"});
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (role[ch] == ROLE_ACTIVE && peak[ch] <= int'(limit) && peak[ch] != 511) begin
        fail($sformatf("%s: channel %0d peaked at %0d, under the limit", name, ch, peak[ch]));
      end
    end

    // Back to regulation
    det_vout = 0.8;
    cfg.oc_phase_limit = 10'd280;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (role[ch] == ROLE_ACTIVE) det_amps[ch] = 4.0;
    end
    wait_tick(20);
    expect_quiet({"after ", name});
  endtask

  // Pins channel 1 at full scale and forces the others to a ripple from 220
  // to 300 LSB with the peak once a period, from the third tick on. With
  // stuck_en high the phase must be retired as STUCK, and with it low as
  // OC_PHASE with the value 511 by the persistence, which the model leaves
  // out, so the model check is off then.
  task automatic pinned_overload(input string name);
    int unsigned start;
    int unsigned bound;
    bit stuck_on;
    bit oc_seen;
    bit other_event;
    logic [15:0] oc_value;
    stuck_on = cfg.stuck_en;
    det_check = stuck_on;
    det_fires.delete();
    oc_seen = 1'b0;
    other_event = 1'b0;
    oc_value = '0;
    wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
    start = cycle;
    force_sample[1] = 511;
    force_en[1] = 1'b1;
    wait_tick(3);
    model_rail_ticks = 0;
    while (role[1] != ROLE_RETIRED && cycle - start < 12 * PERIOD) begin
      for (int ch = 0; ch < active_channels(); ch++) begin
        if (ch != 1) begin
          force_sample[ch] = (((cycle + ch * PERIOD / 3) % PERIOD) < 4 * SAMPLE_CYCLES) ?
              300 : 220;
          force_en[ch] = 1'b1;
        end
      end
      step();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phase_fault[ch] && ch == 1 && prot_event[ch].valid &&
            prot_event[ch].code == FLT_OC_PHASE) begin
          oc_seen  = 1'b1;
          oc_value = prot_event[ch].value;
        end else if (phase_fault[ch] && !stuck_on) begin
          other_event = 1'b1;
        end
      end
    end
    if (stuck_on) begin
      bound = (int'(SPEC_STUCK_PERIODS) + 2) * PERIOD + 4;
      if (role[1] != ROLE_RETIRED || det_last_code[1] != FLT_STUCK ||
          det_last_value[1][13:12] != 2'd1) begin
        fail($sformatf("%s: role %s code %s value %h", name, role[1].name(),
                       det_last_code[1].name(), det_last_value[1]));
      end
    end else begin
      bound = (int'(cfg.oc_persist) + 1) * PERIOD + 4;
      if (role[1] != ROLE_RETIRED || !oc_seen || $signed(oc_value) != 511 || other_event) begin
        fail($sformatf("%s: role %s, OC_PHASE %b value %0d, other fault %b", name,
                       role[1].name(), oc_seen, $signed(oc_value), other_event));
      end
    end
    if (role[1] == ROLE_RETIRED && cycle - start > bound) begin
      fail($sformatf("%s: retired after %0d cycles, bound %0d", name, cycle - start, bound));
    end
    if (model_rail_ticks == 0) fail({name, ": the others never made a rail overcurrent"});
    step(4);
    clear_faults();
    set_load(4.0);
    for (int ch = 0; ch < active_channels(); ch++) det_amps[ch] = 4.0;
    wait_tick(20);
    det_check = 1'b1;
    expect_quiet({"after the ", name});
  endtask

  task automatic test_detect_rail();
    int values[3] = '{511, -512, 100};
    det_setup();
    wait_tick(20);

    // Every ACTIVE sensor pinned in the same sample, and every one frozen at
    // a value inside the limits, which is a rail whose current does not move
    foreach (values[i]) begin
      wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
      for (int ch = 0; ch < active_channels(); ch++) begin
        force_sample[ch] = values[i];
        force_en[ch] = 1'b1;
      end
      wait_tick(4 * int'(SPEC_STUCK_PERIODS));
      expect_quiet($sformatf("all sensors at %0d", values[i]));
      force_en = '0;
      wait_tick(20);
    end

    // Output shorted with the reset limit and with no phase limit
    rail_short("output short", 10'd280);
    rail_short("output short, no phase limit", 10'd511);

    // A hiccup after a short leaves the phases at unequal currents far above
    // full scale, which decay at the same rate with every phase tri-stated
    cfg.oc_phase_limit = 10'd511;
    det_vout = 0.0;
    for (int ch = 0; ch < active_channels(); ch++) det_amps[ch] = (ch == 0) ? 160.0 : 30.0;
    wait_cycle_in_period($urandom_range(PERIOD - 1, 0));
    seq_ctrl.run = 1'b0;
    wait_tick(int'(SPEC_STUCK_PERIODS) + 2);
    if (det_amps[0] < 26.0) fail($sformatf("channel 0 left full scale too soon, %0.1f A", det_amps[0]));
    wait_tick(8);
    expect_quiet("hiccup after a short");
    seq_ctrl.run = 1'b1;
    det_vout = 0.8;
    cfg.oc_phase_limit = 10'd280;
    for (int ch = 0; ch < active_channels(); ch++) det_amps[ch] = 4.0;
    wait_tick(20);
    expect_quiet("after the hiccup");

    // A start into a short, where one phase reached full scale on its first
    // pulse and the others still rise. The full-scale cut makes that phase
    // decay through its body diode, so it starts at 130 A to stay at full
    // scale for the whole wait.
    cfg.oc_phase_limit = 10'd511;
    seq_ctrl.diode_emul = 1'b1;
    det_vout = 0.0;
    for (int ch = 0; ch < NUM_CH; ch++) det_on[ch] = 4.0;
    for (int ch = 0; ch < active_channels(); ch++) det_amps[ch] = (ch == 0) ? 130.0 : 0.0;
    wait_tick(int'(SPEC_STUCK_PERIODS) + 2);
    if (det_amps[0] < 26.0) fail($sformatf("channel 0 left full scale too soon, %0.1f A", det_amps[0]));
    wait_tick(4);
    expect_quiet("start into a short");
    seq_ctrl.diode_emul = 1'b0;
    det_vout = 0.8;
    cfg.oc_phase_limit = 10'd280;
    set_load(4.0);
    for (int ch = 0; ch < active_channels(); ch++) det_amps[ch] = 4.0;
    wait_tick(20);
    expect_quiet("after the start into a short");

    // One ACTIVE phase, the others SHED
    for (int ch = 1; ch < active_channels(); ch++) role[ch] = ROLE_SHED;
    wait_tick(10);
    rail_short("output short, one phase", 10'd280);
    rail_short("output short, one phase, no phase limit", 10'd511);
    for (int ch = 1; ch < active_channels(); ch++) role[ch] = ROLE_ACTIVE;
    wait_tick(20);

    // A single pinned sensor is still a phase fault
    det_fires.delete();
    force_sample[1] = 511;
    force_en[1] = 1'b1;
    wait_tick(int'(SPEC_STUCK_PERIODS) + 2);
    if (role[1] != ROLE_RETIRED || det_last_code[1] != FLT_STUCK) begin
      fail($sformatf("one sensor pinned beside the rail faults: role %s code %s",
                     role[1].name(), det_last_code[1].name()));
    end
    step(4);
    clear_faults();
    wait_tick(12);
    expect_quiet("after the rail faults");

    // A pinned phase is cut every period, and with three phases the other
    // two then carry half as much again, so their ripple peaks pass the limit
    // and every period after the first two is a rail overcurrent
    pinned_overload("pinned sensor that overloads the others");

    // The same with the persistence at its reset count, which the stuck
    // detector must beat, and with the stuck detector off, which leaves the
    // phase to the persistence
    cfg.oc_persist = SPEC_OC_PERSIST;
    pinned_overload("pinned sensor that overloads the others, reset oc_persist");
    cfg.stuck_en = 1'b0;
    pinned_overload("pinned sensor that overloads the others, stuck_en low");
    cfg.stuck_en = 1'b1;
    cfg.oc_persist = 8'd255;
  endtask

  // Shorted high sides placed at every cycle of the period, counted back from
  // the channel's own period start. The pulse that follows a short taken just
  // before the start runs on top of it, so the current can clip at full scale
  // by the first off sample. Every placement must end in SHORT within the
  // bound, with the model checked in every cycle.
  localparam int unsigned SPEC_SHORT_BOUND_CYCLES = 110;

  task automatic short_placement(input int unsigned ch, input int unsigned lead,
                                 input real amps, inout int unsigned worst,
                                 inout int unsigned misses);
    int unsigned start;
    int unsigned waited;
    string trace[$];
    while ((cycle + lead) % PERIOD != det_offset[ch] % PERIOD) step();
    det_fires.delete();
    det_short_high[ch] = 1'b1;
    start = cycle;
    waited = 0;
    while (role[ch] != ROLE_RETIRED && waited < 12 * PERIOD) begin
      if (isense_valid[ch]) begin
        trace.push_back($sformatf("%0d:%0d%s", cycle - start, $signed(isense[ch]),
                                  (det_quiet[ch] + 1 >= SPEC_OFF_WINDOW) ? "off" : ""));
      end
      step();
      waited++;
    end
    if (role[ch] != ROLE_RETIRED || det_last_code[ch] != FLT_SHORT ||
        det_last_fire_cycle[ch] - start > SPEC_SHORT_BOUND_CYCLES || detector_events() != 1) begin
      string line;
      misses++;
      line = "";
      foreach (trace[i]) if (i < 10) line = {line, " ", trace[i]};
      fail($sformatf({"short %0d cycles ahead of the period start of channel %0d at %0.1f A: ",
                      "%s after %0d cycles, %0d events, samples%s"}, lead, ch, amps,
                     det_last_code[ch].name(), det_last_fire_cycle[ch] - start, detector_events(),
                     line));
    end else if (det_last_fire_cycle[ch] - start > worst) begin
      worst = det_last_fire_cycle[ch] - start;
    end
    step(4);
    det_short_high[ch] = 1'b0;
    role[ch] = ROLE_ACTIVE;
    det_amps[ch] = amps;
    det_fires.delete();
    wait_tick(3);
    expect_quiet("after a placed short");
  endtask

  task automatic test_detect_short_start();
    int unsigned worst;
    int unsigned misses;
    real amps;
    if (!$value$plusargs("short_amps=%f", amps)) amps = 8.0;
    det_setup();

    // Each channel sees its samples at its own point of the period
    for (int ch = 0; ch < NUM_CH; ch++) begin
      det_offset[ch] = ch * PERIOD / active_channels() + (5 * ch) % SAMPLE_CYCLES;
    end
    set_load(amps);
    for (int k = 0; k < NUM_CH; k++) if (role[k] == ROLE_ACTIVE) det_amps[k] = amps;
    wait_tick(15);

    worst = 0;
    misses = 0;
    for (int ch = 0; ch < active_channels(); ch++) begin
      for (int lead = 1; lead <= 48; lead++) short_placement(ch, lead, amps, worst, misses);
    end
    for (int lead = 49; lead <= PERIOD; lead += 5) short_placement(0, lead, amps, worst, misses);
    $display("placed shorts at %0.1f A: %0d missed, slowest SHORT after %0d cycles", amps, misses,
             worst);
  endtask
