// Sequencer unit testbench
`timescale 1ns / 1ps

// Output voltage behind an ideal loop: it follows the reference while the
// phases run, cannot be pulled down in diode emulation, and leaks away with
// the phases off.
class tk_seq_plant;
  real vout_mv;
  real tau_cycles;
  real leak_mv;
  bit twin_on;
  real twin_mv;
  bit shorted;

  function new();
    vout_mv = 0.0;
    tau_cycles = 400.0;
    leak_mv = 0.0004;
    twin_on = 1'b0;
    twin_mv = 0.0;
    shorted = 1'b0;
  endfunction

  // A twin that owns the drive holds the output at its own reference, and a
  // shorted output stays at 0 V
  function void step(logic run, logic diode_emul, int ref_mv);
    real dv;
    if (shorted) begin
      dv = -vout_mv;
    end else if (!run && twin_on) begin
      dv = (twin_mv - vout_mv) / tau_cycles;
    end else if (run) begin
      dv = (real'(ref_mv) - vout_mv) / tau_cycles;
      if (diode_emul && dv < 0.0) dv = -leak_mv;
    end else begin
      dv = -leak_mv;
    end
    vout_mv = vout_mv + dv;
    if (vout_mv < 0.0) vout_mv = 0.0;
  endfunction

  // Window ADC code, round((R - Vout) / 2 mV) clipped to 9 bits
  function int adc_code(int ref_mv);
    int code;
    code = $rtoi($floor((real'(ref_mv) - vout_mv) / 2.0 + 0.5));
    if (code > 255) code = 255;
    if (code < -256) code = -256;
    return code;
  endfunction
endclass

module tb_tk_seq;
  import tk_pkg::*;

  localparam int unsigned SETTLE_SAMPLES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 8_000_000;

  logic clk = 1'b0;
  logic rst_n;

  always #6.25 clk = ~clk;

  cfg_seq_t cfg;
  host_cmd_t cmd;
  logic rail_en;
  logic trk_valid;
  ref_mv_t trk_code;
  logic tick;
  err_sample_t err_s2;
  prot_ctrl_t prot;
  logic phases_ready;
  logic own;

  ref_mv_t adc_ref_code;
  seq_ctrl_t ctrl;
  duty_preload_t preload;
  ref_ff_t feed_forward;
  seq_status_t status;
  logic pgood;
  logic tmr_err;

  // Cross-strap controls: standby follows the drive, the rest from the tests
  logic xs_adopt;
  logic xs_takeover;
  logic xs_planned;
  logic xs_resume_ok;
  xs_ctrl_t xs_ctrl;
  xs_mirror_t xs_mirror;
  seq_xs_state_t xs_state;

  assign xs_ctrl = '{
          standby: !own,
          adopt: xs_adopt,
          peer_frame: 1'b0,
          set_start: 1'b0,
          takeover: xs_takeover,
          planned: xs_planned,
          resume_ok: xs_resume_ok
      };

  // Total phase current, driven by the tests of the takeover ramp
  itot_t itotal_in;

  // Zero phase current, period ticks every cfg.period cycles while
  // period_on is set, and the loop's x0
  logic izero_in;
  logic period_tick_in;
  bit period_on;
  int period_count;
  logic signed [ACC_W-1:0] x0_in;

  tk_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seq_cfg(cfg),
      .cfg_all_cmd(cmd),
      .sync_seq_rail_en(rail_en),
      .trk_valid(trk_valid),
      .trk_code(trk_code),
      .tb_all_tick_us(tick),
      .vloop_all_err_s2(err_s2),
      .prot_all_ctrl(prot),
      .pm_seq_phases_ready(phases_ready),
      .own_all_drive(own),
      .bal_all_itotal(itotal_in),
      .bal_seq_izero(izero_in),
      .dpwm_all_period_tick(period_tick_in),
      .vloop_seq_x0(x0_in),
      .cfg_seq_oc_limit(13'd1440),
      .cfg_seq_avg_shift(4'd3),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .adc_ref_code(adc_ref_code),
      .seq_all_ctrl(ctrl),
      .seq_vloop_preload(preload),
      .seq_vloop_ff(feed_forward),
      .seq_all_status(status),
      .seq_xs_state(xs_state),
      .pgood(pgood),
      .seq_scrub_tmr_err(tmr_err)
  );

  tk_seq_plant plant;

  int errors;
  longint cycle;
  string test_name;

  // Cycle count and watchdog. The count moves at the rising edge so that the
  // falling-edge processes all read the same value, in whatever order they run.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Reference arithmetic from the specification
  function automatic int margin_of(int target);
    return (target + 10) / 20;
  endfunction

  function automatic int goal_of(int target, margin_e margin);
    int goal;
    goal = target;
    if (margin == MARGIN_UP) goal = target + margin_of(target);
    if (margin == MARGIN_DOWN) goal = target - margin_of(target);
    if (goal > 1023) goal = 1023;
    return goal;
  endfunction

  function automatic bit is_running(seq_state_e state);
    return state inside {SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};
  endfunction

  // CCM word of a start in CCM at a reference of ref_mv
  function automatic int ccm_word(int ref_mv);
    longint duty;
    duty = ((longint'(ref_mv) * longint'(cfg.vin_recip)) >>> 16) - 16 * longint'(cfg.dead_time);
    return duty < 0 ? 0 : int'(duty);
  endfunction

  // Plant-side stimulus: ADC, loop sample stream, timebase, phase manager
  int adc_queue_code[$];
  longint adc_queue_due[$];
  int discard_left;
  bit seed_next;
  int ready_delay_cycles;
  int ready_count;
  int err_override;
  bit err_override_en;
  bit ready_forced;
  bit ready_force_value;
  int err_script[$];
  // With pass_inflight a sample that the loop decided before a reference step
  // arrives, valid and unseeded, when it falls due in the step's cycle
  bit pass_inflight;
  bit inflight;
  int inflight_seen;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_s2 <= '0;
      tick <= 1'b0;
      phases_ready <= 1'b0;
      adc_queue_code.delete();
      adc_queue_due.delete();
      discard_left = 0;
      seed_next = 1'b0;
      ready_count = 0;
    end else begin
      plant.step(ctrl.run, ctrl.diode_emul, int'(adc_ref_code));

      inflight = pass_inflight && ctrl.ref_step && adc_queue_due.size() > 0 &&
          adc_queue_due[0] == cycle;
      if (ctrl.ref_step) begin
        discard_left = SETTLE_SAMPLES;
        seed_next = 1'b1;
      end

      if (cycle % ADC_SAMPLE_CYCLES == 0) begin
        adc_queue_code.push_back(err_override_en ? err_override : plant.adc_code(int'(adc_ref_code)
                                 ));
        adc_queue_due.push_back(cycle + ADC_SAMPLE_CYCLES + 2);
      end

      err_s2 <= '0;
      if (adc_queue_due.size() > 0 && adc_queue_due[0] == cycle) begin
        int code;
        code = adc_queue_code.pop_front();
        void'(adc_queue_due.pop_front());
        if (inflight) begin
          err_s2 <= '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(code)};
          inflight_seen++;
        end else if (discard_left > 0) begin
          discard_left--;
        end else begin
          if (ctrl.state == SEQ_PREBIAS && err_script.size() > 0) code = err_script.pop_front();
          err_s2 <= '{valid: 1'b1, seed: seed_next, err: adc_err_t'(code)};
          seed_next = 1'b0;
        end
      end

      tick <= (cycle % CLK_PER_US) == 0;
      period_tick_in <= period_on && period_count == 0;
      period_count = (period_count + 1 >= int'(cfg.period)) ? 0 : period_count + 1;

      if (ready_forced) begin
        phases_ready <= ready_force_value;
      end else if (ctrl.state inside {SEQ_OFF, SEQ_LATCHED} ||
                   (ctrl.state == SEQ_STANDBY && !own)) begin
        ready_count = 0;
        phases_ready <= 1'b0;
      end else if (ready_count >= ready_delay_cycles) begin
        phases_ready <= 1'b1;
      end else begin
        ready_count++;
      end
    end
  end

  // Balance model for the back-off tests: six phases, one sample each every 16
  // cycles two cycles apart, averaged over 2^3 samples with 10 fractional
  // bits, rounded to the LSB and summed, as the balance unit's total
  localparam int unsigned BAL_PHASES = 6;
  localparam int unsigned BAL_SHIFT = 3;
  bit bal_model_on;
  int bal_raw_total;
  longint bal_average[BAL_PHASES];

  always @(negedge clk) begin
    if (rst_n && bal_model_on) begin
      int total;
      total = 0;
      for (int k = 0; k < BAL_PHASES; k++) begin
        if ((cycle + 2 * k) % ADC_SAMPLE_CYCLES == 0) begin
          longint difference;
          difference = longint'(bal_raw_total) * 1024 / BAL_PHASES - bal_average[k];
          bal_average[k] += (difference + (1 << (BAL_SHIFT - 1))) >>> BAL_SHIFT;
        end
        total += int'((bal_average[k] + 512) >>> 10);
      end
      itotal_in = itot_t'(total);
    end
  end

  // Inputs as the DUT samples them at each rising edge
  cfg_seq_t s_cfg;
  cfg_seq_t s1_cfg;
  err_sample_t s_err;
  logic s_tick;
  logic s_izero;
  logic s_period_tick;
  logic signed [ACC_W-1:0] s_x0;
  logic s_trk_valid;
  logic s1_trk_valid;
  ref_mv_t s_trk_code;
  ref_mv_t s1_trk_code;
  prot_ctrl_t s_prot;
  host_cmd_t s_cmd;
  logic s_rail_en;
  logic s_own;
  logic s_phases_ready;
  xs_ctrl_t s_xs_ctrl;
  xs_mirror_t s_xs_mirror;

  always @(posedge clk) begin
    s_prot <= prot;
    s_cmd <= cmd;
    s_rail_en <= rail_en;
    s_own <= own;
    s_phases_ready <= phases_ready;
    s_xs_ctrl <= xs_ctrl;
    s_xs_mirror <= xs_mirror;
    s1_cfg <= s_cfg;
    s_cfg <= cfg;
    s_err <= err_s2;
    s_tick <= tick;
    s_izero <= izero_in;
    s_period_tick <= period_tick_in;
    s_x0 <= x0_in;
    s1_trk_valid <= s_trk_valid;
    s_trk_valid <= trk_valid;
    s1_trk_code <= s_trk_code;
    s_trk_code <= trk_code;
  end

  // Back-off flag: at the end of every 16-cycle window from reset, the total
  // plus 2^avg_shift times its change since the last window end, against 7/8
  // of the limit
  int m_window;
  int m_window_total;
  bit m_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_window <= 0;
      m_window_total <= 0;
      m_over <= 1'b0;
    end else begin
      m_window <= (m_window + 1) % ADC_SAMPLE_CYCLES;
      if (m_window == ADC_SAMPLE_CYCLES - 1) begin
        m_window_total <= int'(itotal_in);
        m_over <= int'(itotal_in) + 8 * (int'(itotal_in) - m_window_total) > 1440 - 1440 / 8;
      end
    end
  end

  // Scoreboard: pre-bias average, ramp model, power-good timing
  seq_state_e prev_state;
  int avg_sum;
  int avg_window[$];
  bit avg_active;
  int exp_vout;
  bit exp_vout_valid;
  int model_ref;
  int model_div;
  bit model_on;
  int model_start;
  bit model_diode_done;
  bit model_ccm;
  bit model_limit_next;
  int ref_steps;
  int prebias_entries;
  int ramp_entries;
  longint full_due;
  int full_duty;
  int ccm_starts;
  int full_preloads;
  int averages;
  int jump_steps;
  int ff_up;
  int ff_down;
  int ff_reported;
  bit expect_regulate;
  bit diode_seen;
  bit pg_in;
  int pg_timer;
  int pg_rises;
  bit prev_pgood;
  bit prev_diode;
  int prev_ref;
  int hiccup_ticks;
  bit check_ramp_model;
  bit m_pending;
  bit m_pgood;
  bit pg_credit;
  bit pending_next;
  bit m_regulate;
  bit m_last_in;
  bit m_last_low;
  bit m_last_far;
  int m_stall;
  bit m_free;
  bit m_held;
  int m_sensed;
  int m_held_ref;
  bit resumed;
  bit reseeded;
  int m_pin_low;
  int resume_ref;
  int takeover_reseeds;
  bit reseed_due;
  int m_wait;
  int takeover_waits_expired;
  int reseed_mv;
  int reseed_preloads;
  bit follow_prev;
  int mirror_steps;
  int takeover_resumes;
  int takeover_latched;
  int pg_credits;
  int takeover_restarts;
  bit m_zero_seen;
  bit m_discontinuous;
  bit m_deep;
  int de_end_preloads;
  int state_trace[$];
  int ref_trace[$];
  bit trace_on;

  always @(negedge clk) begin
    if (rst_n) begin
      if (trace_on) begin
        state_trace.push_back(int'(ctrl.state));
        ref_trace.push_back({int'(adc_ref_code), ctrl.ref_step, pgood, ctrl.diode_emul, ctrl.ramping,
                             feed_forward.valid});
      end

      // State transitions that the inputs decide, with the takeover rules
      begin
        bit requested;
        bit enabled;
        bit checked;
        bit image;
        seq_state_e expected;
        requested = s_cfg.en_pin_sel ? (s_rail_en || m_pin_low < 7) : s_cfg.sw_en;
        enabled   = requested && (s_own || s_xs_ctrl.takeover);
        checked   = 1'b1;
        expected  = prev_state;
        pending_next = 1'b0;
        resumed = 1'b0;
        reseeded = 1'b0;
        pg_credit = 1'b0;
        if (s_prot.latch) begin
          expected = SEQ_LATCHED;
        end else if (s_prot.hiccup && prev_state != SEQ_LATCHED) begin
          expected = SEQ_HICCUP;
        end else begin
          case (prev_state)
            SEQ_OFF, SEQ_STANDBY: begin
              image = s_xs_ctrl.takeover && s_xs_ctrl.resume_ok && s_xs_mirror.set_valid &&
                  enabled && !m_pending;
              if (s_xs_ctrl.takeover && s_xs_ctrl.resume_ok && s_xs_mirror.set_valid &&
                  s_xs_mirror.seq.state == SEQ_LATCHED) begin
                expected = SEQ_LATCHED;
                takeover_latched++;
              end else if (image && s_xs_ctrl.planned && s_xs_mirror.seq.state == SEQ_REGULATE) begin
                expected = SEQ_REGULATE;
                resumed = 1'b1;
                resume_ref = int'(s_xs_mirror.seq.ref_mv);
                pg_credit = s_xs_mirror.seq.pgood && m_last_in;
              end else if (image && !s_xs_ctrl.planned) begin
                expected = SEQ_STANDBY;
                pending_next = 1'b1;
                m_regulate = s_xs_mirror.seq.state == SEQ_REGULATE;
                m_pgood = s_xs_mirror.seq.pgood;
                m_held_ref = int'(s_xs_mirror.seq.ref_mv);
              end else if (m_pending && enabled && !s_phases_ready && s_cfg.prebias_max_us != 0 &&
                           m_wait >= int'(s_cfg.prebias_max_us)) begin
                // The wait has the PREBIAS time limit
                expected = SEQ_PREBIAS;
                takeover_waits_expired++;
              end else if (m_pending && enabled && !s_phases_ready) begin
                expected = SEQ_STANDBY;
                pending_next = 1'b1;
              end else if (m_pending && enabled) begin
                if (m_regulate && m_last_in) begin
                  expected = SEQ_REGULATE;
                  resumed = 1'b1;
                  resume_ref = m_held_ref;
                  pg_credit = m_pgood;
                  takeover_resumes++;
                end else if (m_regulate && m_last_low && s_xs_mirror.set_valid) begin
                  // Output fell below the window: ramp from the measured output
                  expected = SEQ_RAMP;
                  resumed = 1'b1;
                  reseeded = 1'b1;
                  resume_ref = m_sensed;
                  takeover_reseeds++;
                end else begin
                  expected = SEQ_PREBIAS;
                  takeover_restarts++;
                end
              end else begin
                expected = enabled ? SEQ_PREBIAS : (requested ? SEQ_STANDBY : SEQ_OFF);
              end
            end
            SEQ_PREBIAS: begin
              if (!enabled) expected = (requested && !s_own) ? SEQ_STANDBY : SEQ_OFF;
              else if (exp_vout_valid && s_phases_ready) expected = SEQ_RAMP;
            end
            SEQ_RAMP: begin
              if (!s_own) expected = requested ? SEQ_STANDBY : SEQ_OFF;
              else if (!requested) expected = SEQ_STOP;
              else checked = 1'b0;
            end
            SEQ_REGULATE: begin
              if (!s_own) expected = requested ? SEQ_STANDBY : SEQ_OFF;
              else expected = requested ? SEQ_REGULATE : SEQ_STOP;
            end
            SEQ_STOP: begin
              if (!s_own) expected = requested ? SEQ_STANDBY : SEQ_OFF;
              else expected = (prev_ref == 0) ? SEQ_OFF : SEQ_STOP;
            end
            SEQ_HICCUP: begin
              if (hiccup_ticks > int'(s_cfg.hiccup_delay_us)) begin
                expected = enabled ? SEQ_PREBIAS : SEQ_OFF;
              end
            end
            SEQ_LATCHED: expected = s_cmd.clear_latch ? SEQ_OFF : SEQ_LATCHED;
            default: checked = 1'b0;
          endcase
        end
        if (cycle > 1 && checked && ctrl.state != expected) begin
          fail($sformatf(
               "state %s after %s, expected %s",
               ctrl.state.name(),
               prev_state.name(),
               expected.name()
               ));
        end
        if (ctrl.state != SEQ_HICCUP || prev_state != SEQ_HICCUP || s_prot.hiccup) begin
          hiccup_ticks = 0;
        end else if (s_tick) hiccup_ticks++;
        if (!m_pending || !pending_next) begin
          m_wait = 0;
        end else if (s_tick && s_cfg.prebias_max_us != 0 && m_wait < int'(s_cfg.prebias_max_us)) begin
          m_wait++;
        end
        m_pending = pending_next;
        m_pin_low = s_rail_en ? 0 : (m_pin_low < 7 ? m_pin_low + 1 : 7);
      end

      // Reference outside RAMP, REGULATE and STOP: held while a takeover
      // waits, the mirrored one in standby with a valid image, else 512
      begin
        bit follow_now;
        int idle_ref;
        int jump;
        bit step_expected;
        follow_now = m_pending || resumed ||
            (!is_running(ctrl.state) && s_xs_ctrl.standby && s_xs_mirror.set_valid);
        if (m_pending) idle_ref = m_held_ref;
        else if (s_xs_ctrl.standby && s_xs_mirror.set_valid) idle_ref = int'(s_xs_mirror.seq.ref_mv);
        else idle_ref = 512;
        if (cycle > 1 && !is_running(ctrl.state) && int'(adc_ref_code) != idle_ref) begin
          fail($sformatf(
               "reference %0d in %s, expected %0d", adc_ref_code, ctrl.state.name(), idle_ref));
        end
        if (m_pending && (ctrl.state != SEQ_STANDBY || !ctrl.hold)) begin
          fail("takeover wait outside STANDBY or without the hold");
        end

        // Reference steps at pre-bias entry, ramp start, running jumps and mirror jumps above 1 mV
        jump = int'(adc_ref_code) - prev_ref;
        if (jump < 0) jump = -jump;
        step_expected = (ctrl.state == SEQ_PREBIAS && prev_state != SEQ_PREBIAS) ||
            (ctrl.state == SEQ_RAMP && prev_state == SEQ_PREBIAS) ||
            (cycle > 1 && (follow_now || follow_prev) && jump > 1) ||
            (is_running(ctrl.state) && is_running(prev_state) && jump > 1);
        if (ctrl.ref_step) begin
          ref_steps++;
          if (ctrl.state == SEQ_PREBIAS && prev_state != SEQ_PREBIAS) prebias_entries++;
          else if (ctrl.state == SEQ_RAMP && prev_state == SEQ_PREBIAS) ramp_entries++;
          else if (is_running(ctrl.state) && is_running(prev_state)) jump_steps++;
          else mirror_steps++;
        end
        if (ctrl.ref_step != step_expected) begin
          fail($sformatf(
               "ref_step %0b in %s after %s, reference %0d from %0d", ctrl.ref_step,
               ctrl.state.name(), prev_state.name(), adc_ref_code, prev_ref));
        end
        follow_prev = follow_now;

        // Feed-forward while running in CCM: one step per cycle toward the
        // reference until the reported reference meets it. The diode
        // emulation flag itself is checked against the model below.
        begin
          bit ff_live;
          bit ff_expected;
          int ff_size;
          ff_live = cycle > 1 && is_running(ctrl.state) && is_running(prev_state) && !prev_diode &&
              !ctrl.diode_emul;
          ff_expected = ff_live && int'(adc_ref_code) != ff_reported;
          ff_size = (int'(s_cfg.vin_recip) + 32) / 64;
          if (int'(adc_ref_code) < ff_reported) ff_size = -ff_size;
          if (!ff_live) ff_reported = int'(adc_ref_code);
          else if (ff_expected) ff_reported += ff_size > 0 ? 1 : -1;
          if (feed_forward.valid != ff_expected) begin
            fail($sformatf("feed-forward valid %0b in %s after %s, reference %0d from %0d",
                           feed_forward.valid, ctrl.state.name(), prev_state.name(), adc_ref_code,
                           prev_ref));
          end else if (feed_forward.valid && int'(feed_forward.step) != ff_size) begin
            fail($sformatf("feed-forward step %0d, expected %0d", feed_forward.step, ff_size));
          end
          if (feed_forward.valid && ff_size > 0) ff_up++;
          if (feed_forward.valid && ff_size < 0) ff_down++;
        end

        // Last sample against the reference in use
        if (ctrl.ref_step) begin
          m_last_in  = 1'b0;
          m_last_low = 1'b0;
          m_last_far = 1'b0;
        end else if (s_err.valid) begin
          m_last_in = 2 * int'(s_err.err) <= int'(s_cfg.pg_window_mv) &&
              2 * int'(s_err.err) >= -int'(s_cfg.pg_window_mv);
          m_last_low = 2 * int'(s_err.err) > int'(s_cfg.pg_window_mv) && int'(s_err.err) != 255;
          m_last_far = int'(s_err.err) > int'(s_cfg.pg_window_mv) && int'(s_err.err) != 255;
        end
        if (s_err.valid && m_pending) begin
          m_sensed = m_held_ref - 2 * int'(s_err.err);
          if (m_sensed < 0) m_sensed = 0;
          if (m_sensed > 1023) m_sensed = 1023;
        end
      end
      if (pgood && ctrl.state != SEQ_REGULATE) fail("pgood outside REGULATE");
      if (ctrl.run != is_running(ctrl.state)) fail("run does not follow the state");
      if (ctrl.diode_emul) diode_seen = 1'b1;

      // Pre-bias average over the 16 latest samples after the seed
      if (prev_state != SEQ_PREBIAS || ctrl.state != SEQ_PREBIAS) begin
        avg_active = 1'b0;
        if (ctrl.state != SEQ_RAMP || prev_state != SEQ_PREBIAS) exp_vout_valid = 1'b0;
      end else if (s_err.valid) begin
        if (s_err.seed && !avg_active) begin
          avg_active = 1'b1;
          avg_window.delete();
          exp_vout_valid = 1'b0;
        end else if (avg_active) begin
          avg_window.push_back(int'(s_err.err));
          if (avg_window.size() > 16) void'(avg_window.pop_front());
          if (avg_window.size() == 16) begin
            avg_sum = 0;
            foreach (avg_window[i]) avg_sum += avg_window[i];
            exp_vout = 512 - $rtoi($floor(real'(avg_sum) / 8.0 + 0.5));
            if (exp_vout < 0) exp_vout = 0;
            if (exp_vout > 1023) exp_vout = 1023;
            exp_vout_valid = 1'b1;
            averages++;
          end
        end
      end

      // Ramp start, with half the duty in diode emulation and for one period in CCM
      if (full_due != 0 && !is_running(ctrl.state)) full_due = 0;
      if (ctrl.state == SEQ_RAMP && prev_state == SEQ_PREBIAS) begin
        longint duty;
        bit ccm;
        if (!exp_vout_valid) fail("ramp started before 16 samples were averaged");
        duty = (longint'(exp_vout) * longint'(s_cfg.vin_recip)) >>> 16;
        ccm  = exp_vout + 24 >= goal_of(int'(s1_cfg.target_mv), s1_cfg.margin);
        model_ccm = ccm;
        if (ccm) begin
          // Both words of a start in CCM leave out the dead time
          duty -= 16 * longint'(s_cfg.dead_time);
          if (duty < 0) duty = 0;
          full_duty = int'(duty);
          full_due = cycle + longint'(s_cfg.period);
          duty = duty / 2;
          ccm_starts++;
        end else begin
          // Half the pre-bias duty in diode emulation, rounded up
          duty = (duty + 1) / 2;
        end
        if (!preload.valid || preload.duty != duty_t'(duty)) begin
          fail($sformatf(
               "preload valid %0b duty %0d, expected %0d", preload.valid, preload.duty, duty));
        end
        model_ref = exp_vout;
        model_start = exp_vout;
        model_diode_done = 1'b0;
        m_free = 1'b0;
        m_held = 1'b0;
        m_stall = 0;
        model_limit_next = 1'b0;
        if (s_cfg.track_en && s1_trk_valid && int'(s1_trk_code) < model_ref) begin
          model_ref = int'(s1_trk_code);
        end
        model_div = 0;
        model_on = 1'b1;
        exp_vout_valid = 1'b0;
      end else if (full_due != 0 && cycle == full_due) begin
        if (!preload.valid || preload.duty != duty_t'(full_duty)) begin
          fail($sformatf(
               "full preload valid %0b duty %0d, expected %0d one period after the start",
               preload.valid,
               preload.duty,
               full_duty
               ));
        end
        full_due = 0;
        full_preloads++;
      end else if (reseed_due) begin
        longint duty;
        duty = (longint'(reseed_mv) * longint'(s_cfg.vin_recip)) >>> 16;
        if (!preload.valid || preload.duty != duty_t'(duty)) begin
          fail($sformatf("reseed preload valid %0b duty %0d, expected %0d", preload.valid,
                         preload.duty, duty));
        end
        reseed_due = 1'b0;
        reseed_preloads++;
      end else if (prev_diode && !ctrl.diode_emul && ctrl.state inside {SEQ_RAMP, SEQ_REGULATE} &&
                   m_discontinuous && m_deep) begin
        // End of diode emulation after a discontinuous period with x0 below half the CCM word
        if (!preload.valid || preload.duty != duty_t'(ccm_word(prev_ref))) begin
          fail($sformatf("end of diode emulation: preload valid %0b duty %0d, expected %0d",
                         preload.valid, preload.duty, ccm_word(prev_ref)));
        end
        de_end_preloads++;
      end else if (preload.valid) begin
        fail("preload outside the ramp start");
      end else if (reseeded) begin
        // The preload follows a cycle later, from the pre-bias duty of the ramp value
        reseed_due = 1'b1;
        reseed_mv = resume_ref;
        model_ref = resume_ref;
        model_start = resume_ref;
        model_diode_done = 1'b1;
        model_ccm = 1'b0;
        m_free = 1'b0;
        m_held = 1'b1;
        m_stall = 0;
        if (s_cfg.track_en && s1_trk_valid && int'(s1_trk_code) < model_ref) begin
          model_ref = int'(s1_trk_code);
        end
        model_div = 0;
        model_on = 1'b1;
      end else if (resumed) begin
        model_ref = resume_ref;
        if (s_cfg.track_en && s1_trk_valid && int'(s1_trk_code) < model_ref) begin
          model_ref = int'(s1_trk_code);
        end
        model_div = 0;
        model_on = 1'b1;
      end
      if (status.ref_mv != adc_ref_code) fail("status reference differs");
      if (!is_running(ctrl.state)) model_on = 1'b0;

      // The loop is held outside the running states and in the first period of a start in CCM
      if (ctrl.hold != (!is_running(ctrl.state) || full_due != 0)) begin
        fail($sformatf("hold %0b in %s, first period %0b", ctrl.hold, ctrl.state.name(),
                       full_due != 0));
      end

      // Ramp model, 1 mV per ramp_div cycles toward the goal
      if (model_on && check_ramp_model) begin
        int expected;
        int rate;
        int goal;
        bit free_next;
        expected = model_ref;
        if (int'(adc_ref_code) != expected) begin
          fail($sformatf(
               "reference %0d, model %0d (ramp %0d) in %s",
               adc_ref_code,
               expected,
               model_ref,
               ctrl.state.name()
               ));
          model_ref = int'(adc_ref_code);
        end
        // Diode emulation ends for good when tracking holds the ramp at or above its start
        if (ctrl.state == SEQ_RAMP) begin
          if (model_limit_next) model_diode_done = 1'b1;
          if (ctrl.diode_emul != (model_ref < goal_of(int'(s1_cfg.target_mv), s1_cfg.margin) &&
                                  !model_diode_done && !(model_ccm && model_ref >= model_start))) begin
            fail($sformatf(
                 "diode_emul %0b with ramp %0d from %0d", ctrl.diode_emul, model_ref, model_start));
          end
        end
        if (ctrl.state == SEQ_REGULATE) begin
          if (ctrl.ramping != (expected != goal_of(int'(s1_cfg.target_mv), s1_cfg.margin))) begin
            fail($sformatf("ramping %0b in REGULATE at %0d", ctrl.ramping, adc_ref_code));
          end
        end
        if (expect_regulate && ctrl.state == SEQ_RAMP) fail("RAMP did not end at the goal");
        goal = (ctrl.state == SEQ_STOP) ? 0 : goal_of(int'(s_cfg.target_mv), s_cfg.margin);
        expect_regulate = ctrl.state == SEQ_RAMP && model_ref == goal;
        rate = (cfg.ramp_div == 0) ? 1 : int'(cfg.ramp_div);
        free_next = m_free || m_stall >= 256 * rate;
        if (ctrl.state == SEQ_RAMP && m_over && !m_free) begin
          // Above 7/8 of the total current limit the ramp steps back down
          m_stall++;
          m_held = 1'b1;
          if (model_div < rate - 1) begin
            model_div++;
          end else if (model_ref > 0) begin
            model_ref--;
            model_div = 0;
          end
        end else if (ctrl.state == SEQ_RAMP && !m_free &&
                     (m_last_far || (m_held && model_ref + 1 == goal && m_last_low))) begin
          // Once held back, the last step waits for a sample inside the window
          m_stall++;
          m_held = 1'b1;
          if (model_div < rate - 1) model_div++;
        end else if (model_ref != goal) begin
          // The first period of a start in CCM holds the ramp
          if (model_div >= rate - 1 && full_due == 0) begin
            model_ref += (model_ref < goal) ? 1 : -1;
            model_div = 0;
            m_stall = 0;
          end else if (model_div < rate - 1) begin
            model_div++;
          end
        end else begin
          model_div = 0;
        end
        if (ctrl.state != SEQ_RAMP || m_free) m_stall = 0;
        if (ctrl.state == SEQ_RAMP) m_free = free_next;
        model_limit_next = 1'b0;
        if (cfg.track_en && s_trk_valid && int'(s_trk_code) < model_ref) begin
          model_limit_next = ctrl.state == SEQ_RAMP && expected >= model_start;
          model_ref = int'(s_trk_code);
        end
      end
      if (prev_state == SEQ_STOP && ctrl.state == SEQ_OFF && prev_ref != 0 && s_own) begin
        fail($sformatf("STOP left at %0d mV", prev_ref));
      end
      // Zero-current flags and the x0 comparison, as the next edge will use them
      m_deep = (s_x0 >>> 10) < longint'(ccm_word(prev_ref) / 2);
      if (ctrl.state == SEQ_RAMP && prev_state == SEQ_PREBIAS) begin
        m_zero_seen = 1'b0;
        m_discontinuous = 1'b0;
      end else if (s_period_tick) begin
        m_discontinuous = m_zero_seen;
        m_zero_seen = prev_diode && s_izero;
      end else if (prev_diode && s_izero) begin
        m_zero_seen = 1'b1;
      end
      prev_ref = int'(adc_ref_code);

      // Power-good: the pg_delay_us-th tick after the first in-window sample
      if (pg_credit) begin
        pg_in = 1'b1;
        pg_timer = 65535;
        pg_credits++;
      end else if (ctrl.state != SEQ_REGULATE || prev_state != SEQ_REGULATE) begin
        pg_in = 1'b0;
        pg_timer = 0;
      end else if (s_err.valid && (2 * int'(s_err.err) > int'(s_cfg.pg_window_mv) ||
                                   2 * int'(s_err.err) < -int'(s_cfg.pg_window_mv))) begin
        pg_in = 1'b0;
        pg_timer = 0;
      end else begin
        if (pg_in && s_tick && pg_timer < 65535) pg_timer++;
        pg_in = pg_in || s_err.valid;
      end
      if (pgood != (pg_in && pg_timer >= int'(s_cfg.pg_delay_us))) begin
        fail($sformatf("pgood %0b, expected %0b (timer %0d)", pgood, !pgood, pg_timer));
      end
      if (pgood && !prev_pgood) pg_rises++;
      prev_pgood = pgood;
      prev_diode = ctrl.diode_emul;
      prev_state = ctrl.state;
    end
  end

  // Helpers
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(seq_state_e state, int limit);
    int count;
    count = 0;
    while (ctrl.state != state) begin
      @(negedge clk);
      count++;
      if (count > limit) begin
        fail($sformatf("timeout waiting for %s, in %s", state.name(), ctrl.state.name()));
        return;
      end
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    cfg = '0;
    cfg.target_mv = 10'd800;
    cfg.ramp_div = 16'd100;
    itotal_in = '0;
    izero_in = 1'b0;
    period_on = 1'b0;
    period_count = 0;
    x0_in = '0;
    m_zero_seen = 1'b0;
    m_discontinuous = 1'b0;
    m_deep = 1'b0;
    bal_model_on = 1'b0;
    bal_raw_total = 0;
    foreach (bal_average[k]) bal_average[k] = 0;
    cfg.pg_window_mv = 8'd24;
    cfg.pg_delay_us = 16'd20;
    cfg.vin_recip = 16'd40265;
    cfg.hiccup_delay_us = 16'd50;
    cfg.period = 8'd192;
    cfg.dead_time = 4'd2;
    cfg.margin = MARGIN_NONE;
    full_due = 0;
    cmd = '0;
    rail_en = 1'b0;
    trk_valid = 1'b0;
    trk_code = '0;
    prot = '0;
    own = 1'b1;
    err_override_en = 1'b0;
    ready_delay_cycles = 800;
    check_ramp_model = 1'b1;
    expect_regulate = 1'b0;
    model_on = 1'b0;
    model_start = 0;
    model_diode_done = 1'b0;
    model_ccm = 1'b0;
    model_limit_next = 1'b0;
    m_free = 1'b0;
    m_held = 1'b0;
    m_stall = 0;
    prev_state = SEQ_OFF;
    prev_ref = 0;
    xs_adopt = 1'b0;
    xs_takeover = 1'b0;
    xs_planned = 1'b0;
    xs_resume_ok = 1'b0;
    xs_mirror = '0;
    m_pending = 1'b0;
    m_pgood = 1'b0;
    pg_credit = 1'b0;
    m_regulate = 1'b0;
    m_last_in = 1'b0;
    m_last_low = 1'b0;
    m_last_far = 1'b0;
    m_sensed = 0;
    m_pin_low = 7;
    reseeded = 1'b0;
    reseed_due = 1'b0;
    m_wait = 0;
    follow_prev = 1'b0;
    resumed = 1'b0;
    ready_forced = 1'b0;
    ready_force_value = 1'b0;
    plant.twin_on = 1'b0;
    pg_in = 1'b0;
    pg_timer = 0;
    prev_pgood = 1'b0;
    prev_diode = 1'b0;
    cycle = 0;
    avg_active = 1'b0;
    exp_vout_valid = 1'b0;
    repeat (5) @(negedge clk);

    // Release with a nonblocking write, so that no falling-edge process acts
    // on the release edge and the first stimulus cycle is the same in any order
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic pulse_prot(bit latch);
    @(negedge clk);
    if (latch) prot.latch = 1'b1;
    else prot.hiccup = 1'b1;
    @(negedge clk);
    prot = '0;
  endtask

  // Start the rail from an output of v0 mV and wait for regulation
  task automatic start_rail(real v0);
    int before_steps;
    plant.vout_mv = v0;
    before_steps = ref_steps;
    diode_seen = 1'b0;
    @(negedge clk);
    cfg.sw_en = 1'b1;
    wait_state(SEQ_PREBIAS, 10);
    wait_state(SEQ_RAMP, 5000);
    if (exp_vout < int'(v0) - 2 || exp_vout > int'(v0) + 2) begin
      fail($sformatf("pre-bias measured %0d mV for %0.1f mV", exp_vout, v0));
    end
    wait_state(SEQ_REGULATE, 200_000);
    if (ref_steps - before_steps != 2) begin
      fail($sformatf("%0d ref_step pulses in one start, expected 2", ref_steps - before_steps));
    end
  endtask

  // Start the rail from an output of v0 mV and return in the first cycle of RAMP
  task automatic start_rail_held(real v0);
    plant.vout_mv = v0;
    @(negedge clk);
    cfg.sw_en = 1'b1;
    wait_state(SEQ_PREBIAS, 10);
    wait_state(SEQ_RAMP, 5000);
  endtask

  // Scenarios
  // One feed-forward step per millivolt of a start's ramp
  task automatic check_ramp_steps(int up, int down, int from_mv, int to_mv);
    int want_up = to_mv > from_mv ? to_mv - from_mv : 0;
    int want_down = from_mv > to_mv ? from_mv - to_mv : 0;
    if (ff_up - up != want_up || ff_down - down != want_down) begin
      fail($sformatf("%0d rising and %0d falling feed-forward steps from %0d to %0d mV", ff_up - up,
                     ff_down - down, from_mv, to_mv));
    end
  endtask

  task automatic test_start_0v();
    int up = ff_up;
    int down = ff_down;
    start_rail(0.0);

    // The whole up-ramp runs in diode emulation and sends no step
    check_ramp_steps(up, down, exp_vout, exp_vout);
    if (!diode_seen) fail("no diode emulation on the up-ramp");
    wait_cycles(20 * CLK_PER_US + 2000);
    if (!pgood) fail("pgood low in regulation");
  endtask

  task automatic test_prebias_400();
    start_rail(400.0);
    if (!diode_seen) fail("no diode emulation on the up-ramp from 0.4 V");
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood low in regulation");
  endtask

  // The end of diode emulation takes the CCM word after a discontinuous period
  // with x0 below half of it, and keeps x0 otherwise
  task automatic test_de_end();
    int words_before;
    period_on = 1'b1;
    izero_in = 1'b1;
    x0_in = (ACC_W)'(100) <<< 10;
    words_before = de_end_preloads;
    start_rail(400.0);
    wait_cycles(10);
    if (de_end_preloads - words_before != 1) fail("no CCM word at the end of a discontinuous ramp");
    stop_rail();

    x0_in = (ACC_W)'(300) <<< 10;
    words_before = de_end_preloads;
    start_rail(400.0);
    wait_cycles(10);
    if (de_end_preloads != words_before) fail("CCM word with x0 above half of it");
    stop_rail();

    izero_in = 1'b0;
    x0_in = (ACC_W)'(100) <<< 10;
    words_before = de_end_preloads;
    start_rail(400.0);
    wait_cycles(10);
    if (de_end_preloads != words_before) fail("CCM word after a continuous ramp");
    stop_rail();

    // Without period ticks no period of diode emulation completes
    izero_in = 1'b1;
    period_on = 1'b0;
    words_before = de_end_preloads;
    start_rail(400.0);
    wait_cycles(10);
    if (de_end_preloads != words_before) fail("CCM word without a period tick");
    $display("de end: %0d CCM words", de_end_preloads);
  endtask

  task automatic test_prebias_860();
    int up = ff_up;
    int down = ff_down;
    start_rail(860.0);
    check_ramp_steps(up, down, exp_vout, int'(cfg.target_mv));
    if (diode_seen) fail("diode emulation on a down-ramp");
    wait_cycles(200);
    if (ccm_starts != 1 || full_preloads != 1) begin
      fail($sformatf("%0d starts in CCM, %0d full preloads", ccm_starts, full_preloads));
    end
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood low in regulation");
  endtask

  // Millivolts that the ramp moves up in the next cycles, and the largest lag
  // of the output behind the reference meanwhile
  task automatic ramp_advance(int cycles, output int rise_mv, output real lag_mv);
    int start_mv;
    start_mv = int'(adc_ref_code);
    lag_mv = 0.0;
    repeat (cycles) begin
      @(negedge clk);
      if (real'(adc_ref_code) - plant.vout_mv > lag_mv) lag_mv = real'(adc_ref_code) - plant.vout_mv;
    end
    rise_mv = int'(adc_ref_code) - start_mv;
  endtask

  // A start at 8 mV/us behind an output that would lag by 90 mV. The output
  // paces the ramp from its start, the ramp steps back while the total is
  // above 7/8 of the limit, and REGULATE is entered from a sample inside the
  // window.
  task automatic test_start_under_load();
    int rise;
    int ref_before;
    real lag;
    cfg.ramp_div = 16'd10;
    plant.tau_cycles = 900.0;
    start_rail_held(0.0);
    wait_cycles(2000);

    // The hold starts at twice the 24 mV window, and the lag may pass that by
    // the converter's step and delay and one ramp step
    ramp_advance(1000, rise, lag);
    if (rise > 80 || rise < 20 || lag > 58.0) begin
      fail($sformatf("paced ramp rose %0d mV in 1000 cycles with the output up to %0.1f mV behind",
                     rise, lag));
    end

    // The back-off acts from the end of the next 16-cycle window
    ref_before = int'(adc_ref_code);
    itotal_in = itot_t'(1261);
    wait_cycles(20 * int'(cfg.ramp_div) + 2 * ADC_SAMPLE_CYCLES);
    if (int'(adc_ref_code) > ref_before - 19) begin
      fail($sformatf("ramp at %0d mV with the current above the threshold, %0d mV before",
                     adc_ref_code, ref_before));
    end
    itotal_in = '0;

    wait_cycles(1000);
    ramp_advance(1000, rise, lag);
    if (rise > 80 || rise < 20 || lag > 58.0) begin
      fail($sformatf("paced ramp rose %0d mV in 1000 cycles with the output up to %0.1f mV behind",
                     rise, lag));
    end
    wait_state(SEQ_REGULATE, 200_000);
    if (plant.vout_mv < 800.0 - 30.0) begin
      fail($sformatf("REGULATE entered with the output at %0.1f mV", plant.vout_mv));
    end
    wait_cycles(20 * CLK_PER_US + 2000);
    if (!pgood) fail("pgood low after a paced start");
    leave_to_off();

    // The next start is paced as well, with no back-off before it
    start_rail_held(0.0);
    wait_cycles(2000);
    ramp_advance(1000, rise, lag);
    if (rise > 80 || lag > 58.0) begin
      fail($sformatf("second start rose %0d mV in 1000 cycles with the output up to %0.1f mV behind",
                     rise, lag));
    end
    wait_state(SEQ_REGULATE, 200_000);
    leave_to_off();
  endtask

  // A light start behind an output that trails the reference by about 90 mV
  // at 8 mV/us and 56 mV at 5 mV/us, as when the integrator carries the
  // up-ramp. With no current near the limit the ramp must still wait for the
  // output from its first step, staying within twice the window and the
  // converter's step and delay, and enter REGULATE from a sample inside the
  // window.
  task automatic test_start_lag();
    int rates[2] = '{10, 16};
    plant.tau_cycles = 900.0;
    foreach (rates[i]) begin
      real lag;
      cfg.ramp_div = 16'(rates[i]);
      start_rail_held(0.0);
      lag = 0.0;
      while (ctrl.state == SEQ_RAMP) begin
        @(negedge clk);
        if (real'(adc_ref_code) - plant.vout_mv > lag) lag = real'(adc_ref_code) - plant.vout_mv;
      end
      if (ctrl.state != SEQ_REGULATE) fail($sformatf("RAMP left for %s", ctrl.state.name()));
      $display("ramp_div %0d: reference at most %0.1f mV ahead, REGULATE entered at %0.1f mV",
               rates[i], lag, plant.vout_mv);
      if (lag > 58.0) begin
        fail($sformatf("ramp_div %0d: reference up to %0.1f mV ahead of the output in RAMP",
                       rates[i], lag));
      end
      if (plant.vout_mv < 800.0 - 30.0) begin
        fail($sformatf("ramp_div %0d: REGULATE entered with the output at %0.1f mV", rates[i],
                       plant.vout_mv));
      end
      wait_cycles(20 * CLK_PER_US + 2000);
      if (!pgood) fail($sformatf("ramp_div %0d: pgood low after the start", rates[i]));
      leave_to_off();
    end
  endtask

  // Back-off on the phase currents themselves. The total rises at 1 LSB per
  // cycle from 40 A, and the balance average lags it by 128 cycles, so the
  // first step back must come within two windows and one ramp step of the
  // moment the phases pass 63 A, long before the average does. It may come a
  // little earlier, by the rounding of the averages.
  task automatic test_backoff_lead();
    longint crossed;
    longint stepped;
    int highest;
    cfg.ramp_div = 16'd20;
    start_rail_held(400.0);
    bal_raw_total = 800;
    bal_model_on = 1'b1;

    // Steady 40 A: the ramp rises without a step back
    highest = int'(adc_ref_code);
    repeat (2000) begin
      @(negedge clk);
      if (int'(adc_ref_code) < highest) fail($sformatf("step back at 40 A, ramp at %0d", adc_ref_code));
      if (int'(adc_ref_code) > highest) highest = int'(adc_ref_code);
    end

    crossed = 0;
    stepped = 0;
    while (stepped == 0 && bal_raw_total < 1600) begin
      @(negedge clk);
      bal_raw_total++;
      if (crossed == 0 && bal_raw_total > 1260) crossed = cycle;
      if (int'(adc_ref_code) < highest) stepped = cycle;
      if (int'(adc_ref_code) > highest) highest = int'(adc_ref_code);
    end
    if (stepped == 0) begin
      fail("no step back with the phases at 80 A");
    end else if (crossed == 0) begin
      // Each rounded average can move the sum by 2^3 + 1 LSB
      if (bal_raw_total <= 1260 - 9 * BAL_PHASES) begin
        fail($sformatf("step back with the phases at %0d LSB", bal_raw_total));
      end else begin
        $display("first step back with the phases at %0d LSB", bal_raw_total);
      end
    end else if (stepped - crossed > 2 * ADC_SAMPLE_CYCLES + int'(cfg.ramp_div) + 8) begin
      fail($sformatf("first step back %0d cycles after the phases passed 63 A (average %0d A)",
                     stepped - crossed, int'(itotal_in) / 20));
    end else begin
      $display("first step back %0d cycles after the phases passed 63 A", stepped - crossed);
    end
    bal_raw_total = 800;
    wait_cycles(2000);
    bal_model_on = 1'b0;
    itotal_in = '0;
    wait_state(SEQ_REGULATE, 200_000);
    leave_to_off();
  endtask

  // Enable pin: lows of one to seven cycles leave a regulating rail alone, and
  // the eighth low cycle in a row starts the soft stop
  task automatic test_pin_low_time();
    bit pgood_dropped;
    cfg.en_pin_sel = 1'b1;
    rail_en = 1'b1;
    plant.vout_mv = 0.0;
    wait_state(SEQ_PREBIAS, 10);
    wait_state(SEQ_REGULATE, 200_000);
    wait_cycles(20 * CLK_PER_US + 2000);
    if (!pgood) fail("pgood low before the glitches");
    pgood_dropped = 1'b0;
    for (int length = 1; length <= 7; length++) begin
      rail_en = 1'b0;
      repeat (length) begin
        @(negedge clk);
        if (!pgood) pgood_dropped = 1'b1;
      end
      rail_en = 1'b1;
      repeat (50) begin
        @(negedge clk);
        if (!pgood) pgood_dropped = 1'b1;
      end
      if (ctrl.state != SEQ_REGULATE) begin
        fail($sformatf("a low of %0d cycles on the pin left REGULATE for %s", length,
                       ctrl.state.name()));
        return;
      end
    end
    if (pgood_dropped) fail("pgood dropped on a short low of the pin");
    rail_en = 1'b0;
    wait_cycles(7);
    if (ctrl.state != SEQ_REGULATE) fail("STOP before the eighth low cycle");
    wait_cycles(1);
    if (ctrl.state != SEQ_STOP) fail($sformatf("%s after eight low cycles", ctrl.state.name()));
    wait_state(SEQ_OFF, 200_000);
  endtask

  // A start into a shorted output holds the ramp, and one whose phases stay
  // above the back-off threshold backs it off to 0 mV. Neither may keep the
  // rail in RAMP, where undervoltage is masked: after 256 ramp steps' time
  // without a step toward the goal the ramp runs to the goal at its rate.
  task automatic test_start_stall();
    longint started;
    cfg.ramp_div = 16'd10;
    plant.shorted = 1'b1;
    start_rail_held(0.0);
    started = cycle;
    wait_state(SEQ_REGULATE, 256 * 10 + 1000 * 10 + 4000);
    if (ctrl.state == SEQ_REGULATE) begin
      $display("shorted start: REGULATE %0d cycles after the ramp start", cycle - started);
    end
    leave_to_off();
    plant.shorted = 1'b0;

    start_rail_held(0.0);
    wait_cycles(3000);
    itotal_in = itot_t'(1261);
    started = cycle;
    wait_state(SEQ_REGULATE, 300 * 10 + 256 * 10 + 1000 * 10 + 4000);
    if (ctrl.state == SEQ_REGULATE) begin
      $display("start over the current threshold: REGULATE %0d cycles later", cycle - started);
    end
    itotal_in = '0;
    leave_to_off();
  endtask

  task automatic test_reseed();
    int steps;
    start_rail(0.0);
    steps = ref_steps;
    pulse_prot(1'b0);
    if (ctrl.state != SEQ_HICCUP) fail("hiccup pulse did not enter HICCUP");
    wait_state(SEQ_PREBIAS, 60 * CLK_PER_US);
    wait_state(SEQ_REGULATE, 200_000);
    if (ref_steps - steps != 2)
      fail($sformatf("%0d ref_step pulses in a restart", ref_steps - steps));
    if (prebias_entries != 2 || ramp_entries != 2) begin
      fail($sformatf("pre-bias entries %0d, ramp entries %0d", prebias_entries, ramp_entries));
    end
  endtask

  task automatic test_tracking();
    // A valid tracking input does nothing while tracking is off
    trk_valid = 1'b1;
    trk_code  = 10'd300;
    start_rail(0.0);
    if (adc_ref_code != 10'd800) fail("tracking off still limited the reference");
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 100_000);

    // The tracking input rises slower than the ramp and stops below target
    trk_code = 10'd0;
    wait_cycles(2);
    cfg.track_en  = 1'b1;
    plant.vout_mv = 0.0;
    wait_cycles(2);
    cfg.sw_en = 1'b1;
    wait_state(SEQ_RAMP, 5000);
    repeat (700) begin
      wait_cycles(150);
      trk_code = trk_code + 10'd1;
    end
    wait_cycles(3 + 100);
    if (ctrl.state != SEQ_RAMP) fail("ramp ended below target while tracking");
    if (adc_ref_code != trk_code) begin
      fail($sformatf("reference %0d not held at the tracking input %0d", adc_ref_code, trk_code));
    end
    if (!ctrl.ramping || ctrl.diode_emul)
      fail("ramping low or diode_emul high while held below target");

    // Tracking ends: the ramp goes on from the held value at the ramp rate
    trk_valid = 1'b0;
    wait_cycles(5 * 100);
    if (adc_ref_code < 10'd703 || adc_ref_code > 10'd706) begin
      fail($sformatf("reference %0d 5 ramp steps after tracking ended", adc_ref_code));
    end
    wait_state(SEQ_REGULATE, 20_000);

    // Tracking again in regulation: down at once, back up at the ramp rate
    trk_code  = 10'd600;
    trk_valid = 1'b1;
    wait_cycles(3);
    if (adc_ref_code != 10'd600 || !ctrl.ramping) fail("reference not limited in REGULATE");
    trk_code = 10'd900;
    wait_cycles(3 + 50 * 100);
    if (adc_ref_code < 10'd648 || adc_ref_code > 10'd652) begin
      fail($sformatf("reference %0d 50 ramp steps after the tracking input rose", adc_ref_code));
    end
    wait_cycles(160 * 100);
    if (adc_ref_code != 10'd800 || ctrl.ramping) fail("reference did not return to target");
  endtask

  // Tracking holds the ramp below target, and the phases must sink an overshoot
  task automatic test_tracking_sink();
    real vout_min;

    // From 0 V, held at 400 mV with the output lifted above the reference
    cfg.track_en = 1'b1;
    trk_valid = 1'b1;
    trk_code = 10'd400;
    start_rail_held(0.0);
    wait_cycles(100 * int'(cfg.ramp_div));
    if (!ctrl.diode_emul) fail($sformatf("no diode emulation at %0d mV", adc_ref_code));
    wait_cycles(310 * int'(cfg.ramp_div));
    if (ctrl.state != SEQ_RAMP || adc_ref_code != 10'd400 || ctrl.diode_emul) begin
      fail($sformatf("%s at %0d mV with diode_emul %0b, expected RAMP held at 400 mV in CCM",
                     ctrl.state.name(), adc_ref_code, ctrl.diode_emul));
    end
    plant.vout_mv = 420.0;
    wait_cycles(2000);
    if (plant.vout_mv > 402.0) begin
      fail($sformatf("output %0.1f mV 2000 cycles after an overshoot of 20 mV", plant.vout_mv));
    end
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 100_000);

    // Into 400 mV with the tracking input below: the pre-bias is kept
    trk_code = 10'd300;
    start_rail_held(400.0);
    if (adc_ref_code != 10'd300 || !ctrl.diode_emul) begin
      fail($sformatf("reference %0d diode_emul %0b at the start into 400 mV", adc_ref_code,
                     ctrl.diode_emul));
    end
    vout_min = plant.vout_mv;
    repeat (5000) begin
      wait_cycles(1);
      if (plant.vout_mv < vout_min) vout_min = plant.vout_mv;
    end
    trk_code = 10'd399;
    repeat (120 * int'(cfg.ramp_div)) begin
      wait_cycles(1);
      if (plant.vout_mv < vout_min) vout_min = plant.vout_mv;
    end
    if (adc_ref_code != 10'd399 || !ctrl.diode_emul) begin
      fail($sformatf("reference %0d diode_emul %0b held below the pre-bias", adc_ref_code,
                     ctrl.diode_emul));
    end
    if (vout_min < 390.0) fail($sformatf("pre-bias of 400 mV pulled down to %0.1f mV", vout_min));
    trk_code = 10'd430;
    wait_cycles(3 + 33 * int'(cfg.ramp_div));
    if (adc_ref_code != 10'd430 || ctrl.diode_emul) begin
      fail($sformatf("reference %0d diode_emul %0b held at 430 mV", adc_ref_code,
                     ctrl.diode_emul));
    end

    // A later fall below the start is followed down in CCM
    trk_code = 10'd350;
    wait_cycles(3);
    if (adc_ref_code != 10'd350 || ctrl.diode_emul || ctrl.state != SEQ_RAMP) begin
      fail($sformatf("%s at %0d mV with diode_emul %0b after the fall to 350 mV",
                     ctrl.state.name(), adc_ref_code, ctrl.diode_emul));
    end
    wait_cycles(3000);
    if (plant.vout_mv > 352.0) fail($sformatf("output %0.1f mV after the fall to 350 mV", plant.vout_mv));
    trk_code = 10'd1023;
    wait_state(SEQ_REGULATE, 200_000);
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 200_000);

    // A tracking input above the target leaves the up-ramp in diode emulation
    start_rail_held(400.0);
    wait_cycles(300 * int'(cfg.ramp_div));
    if (ctrl.state != SEQ_RAMP || !ctrl.diode_emul) begin
      fail($sformatf("%s at %0d mV with diode_emul %0b, tracking above the target",
                     ctrl.state.name(), adc_ref_code, ctrl.diode_emul));
    end
    wait_state(SEQ_REGULATE, 200_000);
  endtask

  // Pre-bias average rounding, halves upward
  task automatic test_prebias_round();
    // Phases ready at once, so the scripted first average is the one used
    ready_delay_cycles = 0;
    for (int run = 0; run < 2; run++) begin
      int sign;
      int expected;
      sign = (run == 0) ? 1 : -1;
      err_script.delete();
      err_script.push_back(sign * 13);
      repeat (12) err_script.push_back(sign * 13);
      repeat (4) err_script.push_back(sign * 12);
      expected = (run == 0) ? 486 : 537;
      plant.vout_mv = real'(expected);
      cfg.sw_en = 1'b1;
      wait_state(SEQ_RAMP, 5000);
      if (exp_vout != expected || int'(adc_ref_code) != expected) begin
        fail($sformatf("pre-bias %0d mV (model %0d), expected %0d", adc_ref_code, exp_vout, expected
             ));
      end
      wait_state(SEQ_REGULATE, 100_000);
      cfg.sw_en = 1'b0;
      wait_state(SEQ_OFF, 100_000);
    end
  endtask

  // A sample decided before the pre-bias step arrives in the step's cycle,
  // valid and not the seed. The average must start after the seed all the
  // same. The rail starts at every offset within the sample interval, so one
  // entry into PREBIAS meets a sample.
  task automatic test_prebias_inflight();
    int entries_hit;
    ready_delay_cycles = 0;
    pass_inflight = 1'b1;
    entries_hit = 0;
    for (int offset = 0; offset < ADC_SAMPLE_CYCLES; offset++) begin
      int seen_before;
      while (cycle % ADC_SAMPLE_CYCLES != offset) @(negedge clk);
      seen_before = inflight_seen;
      plant.vout_mv = 400.0;
      cfg.sw_en = 1'b1;
      wait_state(SEQ_RAMP, 5000);
      if (inflight_seen != seen_before) entries_hit++;
      if (int'(adc_ref_code) != exp_vout) begin
        fail($sformatf("offset %0d: ramp from %0d mV, model %0d", offset, adc_ref_code, exp_vout));
      end
      wait_state(SEQ_REGULATE, 100_000);
      cfg.sw_en = 1'b0;
      wait_state(SEQ_OFF, 100_000);
    end
    if (entries_hit == 0) fail("no entry into PREBIAS met a sample");
    $display("%0d of %0d entries into PREBIAS met a sample", entries_hit, ADC_SAMPLE_CYCLES);
  endtask

  // Margining: slew at the ramp rate, then every target exhaustively
  task automatic test_margin();
    int mismatches;
    start_rail(0.0);
    cfg.margin = MARGIN_UP;
    wait_cycles(3);
    if (!ctrl.ramping) fail("ramping low during the margin slew");
    wait_cycles(45 * 100);
    if (adc_ref_code != 10'd840) fail($sformatf("margin up settled at %0d", adc_ref_code));
    if (ctrl.ramping) fail("ramping high after the margin slew");
    cfg.margin = MARGIN_DOWN;
    wait_cycles(85 * 100);
    if (adc_ref_code != 10'd760) fail($sformatf("margin down settled at %0d", adc_ref_code));

    check_ramp_model = 1'b0;
    cfg.ramp_div = 16'd1;
    mismatches = 0;
    for (int margin = 1; margin <= 2; margin++) begin
      cfg.margin = margin_e'(margin);
      for (int target = 0; target < 1024; target++) begin
        int expected;
        cfg.target_mv = ref_mv_t'(target);
        wait_cycles(3);
        while (ctrl.ramping) @(negedge clk);
        expected = goal_of(target, margin_e'(margin));
        if (int'(adc_ref_code) != expected) begin
          mismatches++;
          fail($sformatf(
               "target %0d margin %0d: reference %0d, expected %0d",
               target,
               margin,
               adc_ref_code,
               expected
               ));
        end
      end
    end
    $display("margin sweep: 2048 targets, %0d mismatches", mismatches);
  endtask

  // Power-good: rise after pg_delay_us in the window, drop at once outside
  task automatic test_pgood();
    cfg.pg_delay_us = 16'd37;
    start_rail(0.0);
    wait_cycles(60 * CLK_PER_US);
    if (!pgood || pg_rises != 1) fail("pgood did not rise once");
    plant.vout_mv = plant.vout_mv - 40.0;
    wait_cycles(2 * ADC_SAMPLE_CYCLES + 4);
    if (pgood) fail("pgood still high outside the window");
    wait_cycles(60 * CLK_PER_US);
    if (!pgood || pg_rises != 2) fail("pgood did not rise again");
    plant.vout_mv = plant.vout_mv + 23.0;
    wait_cycles(4 * ADC_SAMPLE_CYCLES);
    if (!pgood) fail("pgood dropped inside the window");

    // Excursions at many phases against the timebase, checked cycle by cycle
    cfg.pg_delay_us = 16'd3;
    for (int i = 0; i < 24; i++) begin
      wait_cycles(10 * CLK_PER_US + 7 * i);
      plant.vout_mv = plant.vout_mv - 40.0;
    end
    wait_cycles(10 * CLK_PER_US);
    if (pg_rises < 20) fail($sformatf("only %0d pgood rises", pg_rises));
  endtask

  // Soft stop: ramp to zero, then OFF with run low
  task automatic test_soft_stop();
    start_rail(0.0);
    wait_cycles(30 * CLK_PER_US);
    cfg.sw_en = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STOP) fail("enable low did not enter STOP");
    if (pgood) fail("pgood high in STOP");
    wait_state(SEQ_OFF, 100_000);
    if (ctrl.run) fail("run high in OFF");
    if (plant.vout_mv > 20.0) fail($sformatf("output %0.1f mV after soft stop", plant.vout_mv));
  endtask

  // Starts from 790 mV and 780 mV run in CCM with their up-ramp stepped, one from 770 mV runs
  // in diode emulation, and one from 790 mV with the tracking input at 780 mV keeps diode
  // emulation while the ramp is held below its start
  task automatic stop_rail();
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 200_000);
    wait_cycles(100);
  endtask

  task automatic test_prebias_near();
    int up;
    int down;
    int starts;
    int from_mv[2] = '{790, 780};
    foreach (from_mv[i]) begin
      up = ff_up;
      down = ff_down;
      starts = ccm_starts;
      start_rail(real'(from_mv[i]));
      check_ramp_steps(up, down, exp_vout, int'(cfg.target_mv));
      if (diode_seen) fail($sformatf("diode emulation on the start from %0d mV", from_mv[i]));
      wait_cycles(400);
      if (ccm_starts != starts + 1) fail($sformatf("start from %0d mV not in CCM", from_mv[i]));
      stop_rail();
    end

    starts = ccm_starts;
    start_rail(770.0);
    if (!diode_seen) fail("no diode emulation on the start from 770 mV");
    if (ccm_starts != starts) fail("start from 770 mV in CCM");
    stop_rail();

    cfg.track_en = 1'b1;
    trk_valid = 1'b1;
    trk_code = 10'd780;
    start_rail_held(790.0);
    wait_cycles(400);
    if (ctrl.state != SEQ_RAMP || adc_ref_code != 10'd780 || !ctrl.diode_emul) begin
      fail($sformatf("%s at %0d mV with diode_emul %0b, tracking below the start", ctrl.state.name(),
                     adc_ref_code, ctrl.diode_emul));
    end
    trk_code = 10'd1000;
    wait_state(SEQ_REGULATE, 20_000);
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood low in regulation");
  endtask

  // Hiccup delay, latch-off, host clear, pin enable and standby
  task automatic test_hiccup_latch();
    longint entered;
    start_rail(0.0);
    pulse_prot(1'b0);
    entered = cycle;
    if (ctrl.state != SEQ_HICCUP || ctrl.run || !ctrl.hold) fail("HICCUP outputs wrong");
    wait_state(SEQ_PREBIAS, 60 * CLK_PER_US);
    if (cycle - entered < 50 * CLK_PER_US || cycle - entered > 51 * CLK_PER_US + 4) begin
      fail($sformatf("hiccup lasted %0d cycles for 50 us", cycle - entered));
    end
    wait_state(SEQ_REGULATE, 200_000);
    pulse_prot(1'b1);
    if (ctrl.state != SEQ_LATCHED) fail("latch pulse did not enter LATCHED");
    pulse_prot(1'b0);
    wait_cycles(100 * CLK_PER_US);
    if (ctrl.state != SEQ_LATCHED) fail("LATCHED left without clear_latch");
    @(negedge clk);
    cmd.clear_latch = 1'b1;
    @(negedge clk);
    cmd.clear_latch = 1'b0;
    if (ctrl.state != SEQ_OFF) fail("clear_latch did not go to OFF");
    wait_cycles(2);
    if (ctrl.state != SEQ_PREBIAS) fail("no restart after clear_latch with enable high");

    // Enable pin and drive ownership
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 10);
    cfg.en_pin_sel = 1'b1;
    own = 1'b0;
    rail_en = 1'b1;
    wait_cycles(3);
    if (ctrl.state != SEQ_STANDBY) fail("requested without drive did not enter STANDBY");
    own = 1'b1;
    wait_cycles(2);
    if (ctrl.state != SEQ_PREBIAS) fail("drive ownership did not start the rail");
    wait_state(SEQ_REGULATE, 200_000);
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STANDBY) fail("lost drive did not enter STANDBY at once");
    rail_en = 1'b0;
    wait_cycles(7);
    if (ctrl.state != SEQ_STANDBY) fail("STANDBY left before the eighth low cycle");
    wait_cycles(1);
    if (ctrl.state != SEQ_OFF) fail("STANDBY did not return to OFF after eight low cycles");
  endtask

  int seeds_seen;

  always @(posedge clk) begin
    if (rst_n && err_s2.valid && err_s2.seed) seeds_seen++;
  end

  // Falling tracking steps while running, each followed by a seeded sample
  // and, in CCM, by one falling feed-forward step per millivolt the
  // reference fell, ramp steps in STOP included
  task automatic track_step(int to_mv, bit expect_step, bit expect_ff = 1'b1);
    int steps_before;
    int seeds_before;
    int down_before;
    int ref_before;
    int fall_mv;
    #1;
    steps_before = jump_steps;
    seeds_before = seeds_seen;
    down_before = ff_down;
    ref_before = int'(adc_ref_code);
    fall_mv = ref_before - to_mv;
    trk_code = ref_mv_t'(to_mv);
    wait_cycles(4);
    if (expect_step && jump_steps != steps_before + 1) begin
      fail($sformatf("%0d ref_step pulses for a step to %0d mV", jump_steps - steps_before, to_mv));
    end
    if (!expect_step && jump_steps != steps_before)
      fail($sformatf("ref_step for a step to %0d mV", to_mv));
    if (int'(adc_ref_code) != to_mv)
      fail($sformatf("reference %0d, tracking %0d", adc_ref_code, to_mv));
    wait_cycles(6 * ADC_SAMPLE_CYCLES);
    if (expect_step && seeds_seen != seeds_before + 1) fail("no seed sample after the step");
    wait_cycles(fall_mv);
    if (ff_down - down_before != (expect_ff ? ref_before - int'(adc_ref_code) : 0)) begin
      fail($sformatf("%0d falling feed-forward steps for a fall from %0d to %0d mV",
                     ff_down - down_before, ref_before, adc_ref_code));
    end
  endtask

  task automatic test_tracking_step();
    cfg.track_en = 1'b1;
    trk_valid = 1'b1;
    trk_code = 10'd1000;
    start_rail(0.0);
    wait_cycles(20 * CLK_PER_US);
    track_step(700, 1'b1);
    track_step(698, 1'b1);
    track_step(697, 1'b0);
    trk_code = 10'd1000;
    wait_state(SEQ_REGULATE, 200_000);

    // In RAMP after a hiccup, then in STOP
    pulse_prot(1'b0);
    plant.vout_mv = 300.0;
    wait_state(SEQ_RAMP, 200_000);
    wait_cycles(100 * int'(cfg.ramp_div));
    if (ctrl.state != SEQ_RAMP) fail("ramp ended before the tracking step");
    track_step(int'(adc_ref_code) - 100, 1'b1, 1'b0);
    trk_code = 10'd1000;
    wait_state(SEQ_REGULATE, 400_000);
    cfg.sw_en = 1'b0;
    wait_state(SEQ_STOP, 10);
    wait_cycles(100 * int'(cfg.ramp_div));
    track_step(int'(adc_ref_code) - 50, 1'b1);
    wait_state(SEQ_OFF, 200_000);
    $display("tracking steps: %0d ref_step pulses for steps", jump_steps);
  endtask

  // A loaded output keeps falling while the phases wake
  task automatic test_prebias_refresh();
    real vout_at_ramp;
    plant.vout_mv = 860.0;
    plant.leak_mv = 0.1;
    ready_delay_cycles = 40 * CLK_PER_US;
    averages = 0;
    @(negedge clk);
    cfg.sw_en = 1'b1;
    wait_state(SEQ_PREBIAS, 10);
    wait_state(SEQ_RAMP, 100 * CLK_PER_US);
    vout_at_ramp = plant.vout_mv;
    $display("ramp start at %0d mV, output %0.1f mV, %0d averages", adc_ref_code, vout_at_ramp,
             averages);
    if (averages < 17) fail("the average was not refreshed while the phases woke");
    if (real'(adc_ref_code) > vout_at_ramp + 25.0 || real'(adc_ref_code) < vout_at_ramp - 25.0) begin
      fail($sformatf(
           "ramp started at %0d mV with the output at %0.1f mV", adc_ref_code, vout_at_ramp));
    end
  endtask

  // PREBIAS time limit with phases that never become ready
  int start_fails;
  longint start_fail_cycle;
  longint prebias_entry_cycle;
  seq_state_e fail_watch_prev;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ctrl.state == SEQ_PREBIAS && fail_watch_prev != SEQ_PREBIAS) prebias_entry_cycle = cycle;
      if (ctrl.start_fail) begin
        start_fails++;
        start_fail_cycle = cycle;
        if (ctrl.state != SEQ_PREBIAS) fail($sformatf("start_fail in %s", ctrl.state.name()));
      end
      fail_watch_prev = ctrl.state;
    end
  end

  task automatic expect_start_fail(int limit_us);
    longint waited;
    int fails_before;
    fails_before = start_fails;
    wait_state(SEQ_PREBIAS, 60 * CLK_PER_US);
    waited = 0;
    while (start_fails == fails_before && waited < (limit_us + 5) * CLK_PER_US) begin
      @(negedge clk);
      waited++;
    end
    if (start_fails == fails_before) begin
      fail($sformatf("no start_fail within %0d us of PREBIAS", limit_us + 5));
      return;
    end
    waited = start_fail_cycle - prebias_entry_cycle;
    $display("start_fail %0d cycles after PREBIAS entry, limit %0d us", waited, limit_us);
    if (waited < (limit_us - 1) * CLK_PER_US || waited > limit_us * CLK_PER_US + 2) begin
      fail($sformatf("start_fail %0d cycles after PREBIAS entry for %0d us", waited, limit_us));
    end
  endtask

  task automatic test_prebias_timeout();
    ready_delay_cycles = 1_000_000_000;
    cfg.prebias_max_us = 16'd30;
    @(negedge clk);
    cfg.sw_en = 1'b1;
    expect_start_fail(30);

    // One pulse only, and PREBIAS is held until protection answers
    wait_cycles(20 * CLK_PER_US);
    if (start_fails != 1) fail($sformatf("%0d start_fail pulses, expected 1", start_fails));
    if (ctrl.state != SEQ_PREBIAS) fail("PREBIAS left without a hiccup");

    // The hiccup restarts the timer
    pulse_prot(1'b0);
    if (ctrl.state != SEQ_HICCUP) fail("hiccup pulse did not enter HICCUP");
    expect_start_fail(30);
    if (start_fails != 2) fail($sformatf("%0d start_fail pulses after the retry", start_fails));
    pulse_prot(1'b1);
    cmd.clear_latch = 1'b1;
    @(negedge clk);
    cmd.clear_latch = 1'b0;

    // No limit at 0
    cfg.prebias_max_us = 16'd0;
    wait_state(SEQ_PREBIAS, 10);
    wait_cycles(200 * CLK_PER_US);
    if (start_fails != 2 || ctrl.state != SEQ_PREBIAS) fail("start_fail with the limit off");

    // A start that finishes inside the limit
    cfg.sw_en = 1'b0;
    wait_state(SEQ_OFF, 10);
    cfg.prebias_max_us = 16'd30;
    ready_delay_cycles = 800;
    start_rail(0.0);
    if (start_fails != 2) fail("start_fail on a start inside the limit");
  endtask

  // Random enables, faults, margins, targets and output steps under the scoreboard
  task automatic test_random();
    int seed;
    int regulated;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg.ramp_div = 16'($urandom_range(40, 2));
    cfg.pg_delay_us = 16'($urandom_range(30, 0));
    cfg.hiccup_delay_us = 16'($urandom_range(40, 5));
    ready_delay_cycles = $urandom_range(1500, 0);
    regulated = 0;
    repeat (400) begin
      wait_cycles($urandom_range(20000, 10));
      if (ctrl.state == SEQ_REGULATE) regulated++;
      case ($urandom_range(
          11, 0
      ))
        0, 1, 2: cfg.sw_en = !cfg.sw_en;
        3: pulse_prot(1'b0);
        4: if ($urandom_range(3, 0) == 0) pulse_prot(1'b1);
        5, 6: begin
          cmd.clear_latch = 1'b1;
          @(negedge clk);
          cmd.clear_latch = 1'b0;
        end
        7: cfg.margin = margin_e'($urandom_range(2, 0));
        8: cfg.target_mv = ref_mv_t'($urandom_range(950, 650));
        9, 10: plant.vout_mv = plant.vout_mv + real'($urandom_range(120, 0)) - 60.0;
        default: begin
          own = 1'b0;
          wait_cycles($urandom_range(3000, 1));
          own = 1'b1;
        end
      endcase
    end

    // End in regulation
    cmd.clear_latch = 1'b1;
    @(negedge clk);
    cmd.clear_latch = 1'b0;
    cfg.sw_en = 1'b1;
    wait_state(SEQ_REGULATE, 400_000);
    $display("random: %0d of 400 actions taken in REGULATE, %0d pre-bias entries", regulated,
             prebias_entries);
    if (regulated == 0) fail("random run never reached regulation");
  endtask

  // One upset in one copy of each voted register, against an undisturbed run
  task automatic upset_run(bit inject);
    state_trace.delete();
    ref_trace.delete();
    trace_on = 1'b1;
    plant.vout_mv = 0.0;
    cfg.sw_en = 1'b1;
    wait_state(SEQ_PREBIAS, 10);
    wait_cycles(100);

    // Pre-bias sample counter and state
    if (inject) force dut.u_sample_cnt_reg.copy1_q = 5'd16;
    #1;
    if (inject) release dut.u_sample_cnt_reg.copy1_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the sample counter");
    if (inject) force dut.u_state_reg.copy0_q = SEQ_RAMP;
    #1;
    if (inject) release dut.u_state_reg.copy0_q;
    @(negedge clk);

    // Ramp divider, ramp value and state during the ramp
    wait_state(SEQ_RAMP, 5000);
    wait_cycles(777);
    if (inject) force dut.u_div_reg.copy2_q = 16'hffff;
    #1;
    if (inject) release dut.u_div_reg.copy2_q;
    @(negedge clk);
    if (inject) force dut.u_ramp_ref_reg.copy1_q = 10'd1000;
    #1;
    if (inject) release dut.u_ramp_ref_reg.copy1_q;
    @(negedge clk);
    if (inject) force dut.u_state_reg.copy2_q = SEQ_STOP;
    #1;
    if (inject) release dut.u_state_reg.copy2_q;
    @(negedge clk);
    if (inject) force dut.u_diode_reg.copy0_q = '1;
    #1;
    if (inject) release dut.u_diode_reg.copy0_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the diode emulation state");
    if (inject) force dut.u_stall_reg.copy1_q = '1;
    #1;
    if (inject) release dut.u_stall_reg.copy1_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the stall count");

    // Power-good timer
    wait_state(SEQ_REGULATE, 200_000);
    wait_cycles(15 * CLK_PER_US);
    if (inject) force dut.u_pg_reg.copy0_q = '1;
    #1;
    if (inject) release dut.u_pg_reg.copy0_q;
    @(negedge clk);
    if (inject) force dut.u_ff_ref_reg.copy1_q = '0;
    #1;
    if (inject) release dut.u_ff_ref_reg.copy1_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the reported reference");

    // Hiccup delay
    wait_cycles(30 * CLK_PER_US);
    pulse_prot(1'b0);
    wait_cycles(20 * CLK_PER_US);
    if (inject) force dut.u_hiccup_reg.copy1_q = 16'd49;
    #1;
    if (inject) release dut.u_hiccup_reg.copy1_q;
    @(negedge clk);
    if (inject) force dut.u_pin_reg.copy0_q = 3'd0;
    #1;
    if (inject) release dut.u_pin_reg.copy0_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the pin low count");
    if (inject) force dut.u_xs_reg.copy2_q = 3'b111;
    #1;
    if (inject) release dut.u_xs_reg.copy2_q;
    @(negedge clk);
    if (inject && !tmr_err) fail("no disagreement flagged for the takeover flags");
    wait_state(SEQ_PREBIAS, 60 * CLK_PER_US);
    wait_cycles(200);
    trace_on = 1'b0;
  endtask

  task automatic test_upset();
    int golden_state[$];
    int golden_ref  [$];
    upset_run(1'b0);
    golden_state = state_trace;
    golden_ref   = ref_trace;
    reset_dut();
    upset_run(1'b1);
    if (state_trace.size() != golden_state.size()) begin
      fail($sformatf("trace length %0d, undisturbed %0d", state_trace.size(), golden_state.size()));
    end else begin
      for (int i = 0; i < state_trace.size(); i++) begin
        if (state_trace[i] != golden_state[i] || ref_trace[i] != golden_ref[i]) begin
          fail($sformatf(
               "trace differs at %0d: state %0d/%0d outputs %0h/%0h",
               i,
               state_trace[i],
               golden_state[i],
               ref_trace[i],
               golden_ref[i]
               ));
          break;
        end
      end
    end
  endtask

  // Cross-strap: a standby follows the mirrored reference
  task automatic set_image(seq_state_e state, int ref_mv);
    xs_mirror.set_valid = 1'b1;
    xs_mirror.seq.state = state;
    xs_mirror.seq.ref_mv = ref_mv_t'(ref_mv);
    xs_adopt = 1'b1;
    @(negedge clk);
    xs_adopt = 1'b0;
  endtask

  // The drive follows the takeover strobe by one cycle
  task automatic takeover(bit planned, bit resume_ok);
    xs_takeover = 1'b1;
    xs_planned = planned;
    xs_resume_ok = resume_ok;
    @(negedge clk);
    own = 1'b1;
    xs_takeover = 1'b0;
    xs_planned = 1'b0;
    xs_resume_ok = 1'b0;
  endtask

  // Standby with the twin regulating at ref_mv, image adopted, samples settled
  task automatic enter_standby(seq_state_e state, int ref_mv, real vout);
    own = 1'b0;
    plant.twin_on = 1'b1;
    plant.twin_mv = vout;
    plant.vout_mv = vout;
    cfg.sw_en = 1'b1;
    wait_state(SEQ_STANDBY, 10);
    set_image(state, ref_mv);
    wait_cycles(10 * ADC_SAMPLE_CYCLES);
  endtask

  task automatic leave_to_off();
    cfg.sw_en = 1'b0;
    plant.twin_on = 1'b0;
    ready_forced = 1'b0;
    xs_mirror = '0;
    wait_state(SEQ_OFF, 200_000);
    wait_cycles(4);
  endtask

  task automatic test_xs_standby_ref();
    int steps;
    own = 1'b0;
    cfg.sw_en = 1'b1;
    wait_state(SEQ_STANDBY, 10);
    wait_cycles(5);
    if (adc_ref_code != 10'd512) fail("standby without an image is not at 512 mV");
    steps = mirror_steps;
    set_image(SEQ_REGULATE, 780);
    wait_cycles(3);
    if (adc_ref_code != 10'd780) fail($sformatf("standby reference %0d, expected 780", adc_ref_code));
    set_image(SEQ_REGULATE, 781);
    wait_cycles(3);
    set_image(SEQ_REGULATE, 840);
    wait_cycles(3);
    if (adc_ref_code != 10'd840) fail("standby reference did not follow the image");
    xs_mirror.set_valid = 1'b0;
    wait_cycles(3);
    if (adc_ref_code != 10'd512) fail("standby reference not back at 512 mV without an image");
    if (mirror_steps - steps != 3) begin
      fail($sformatf("%0d reference steps in standby, expected 3", mirror_steps - steps));
    end
    if (xs_state.state != SEQ_STANDBY || xs_state.ref_mv != adc_ref_code) begin
      fail("exported state differs from the outputs");
    end

    // Not requested: OFF, still following
    set_image(SEQ_REGULATE, 800);
    cfg.sw_en = 1'b0;
    wait_cycles(3);
    if (ctrl.state != SEQ_OFF || adc_ref_code != 10'd800) fail("OFF standby does not follow");
  endtask

  task automatic test_xs_planned();
    int steps;

    // Resume in REGULATE at the mirrored reference, no pre-bias, no preload
    enter_standby(SEQ_REGULATE, 812, 812.0);
    steps = ref_steps;
    takeover(1'b1, 1'b1);
    if (ctrl.state != SEQ_REGULATE || adc_ref_code != 10'd812) begin
      fail($sformatf("planned takeover in %s at %0d mV", ctrl.state.name(), adc_ref_code));
    end
    plant.twin_on = 1'b0;
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood low after a planned takeover");
    if (ref_steps != steps) fail("reference step at a planned takeover");
    if (adc_ref_code != 10'd800) fail("reference did not slew to the target");
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STANDBY) fail("drive loss after a takeover did not enter STANDBY");
    leave_to_off();

    // The owner's power-good carried over with the last sample inside the window
    enter_standby(SEQ_REGULATE, 800, 800.0);
    xs_mirror.seq.pgood = 1'b1;
    takeover(1'b1, 1'b1);
    if (ctrl.state != SEQ_REGULATE || !pgood) fail("pgood not kept at a planned takeover");
    plant.twin_on = 1'b0;
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood lost after a planned takeover");
    leave_to_off();

    // Mirrored power-good but the output outside the window
    enter_standby(SEQ_REGULATE, 800, 760.0);
    xs_mirror.seq.pgood = 1'b1;
    takeover(1'b1, 1'b1);
    if (ctrl.state != SEQ_REGULATE || pgood) fail("pgood kept with the output outside the window");
    plant.twin_on = 1'b0;
    leave_to_off();

    // A latched owner stays latched
    for (int planned = 0; planned < 2; planned++) begin
      enter_standby(SEQ_LATCHED, 800, 0.0);
      takeover(planned[0], 1'b1);
      if (ctrl.state != SEQ_LATCHED) fail("takeover of a latched image did not latch");
      plant.twin_on = 1'b0;
      wait_cycles(200);
      if (ctrl.state != SEQ_LATCHED) fail("latched takeover left LATCHED");
      cmd.clear_latch = 1'b1;
      @(negedge clk);
      cmd.clear_latch = 1'b0;
      wait_state(SEQ_REGULATE, 200_000);
      leave_to_off();
    end

    // Mirrored state not REGULATE: normal start
    enter_standby(SEQ_RAMP, 500, 500.0);
    takeover(1'b1, 1'b1);
    if (ctrl.state != SEQ_PREBIAS) fail("planned takeover from RAMP did not start in PREBIAS");
    plant.twin_on = 1'b0;
    wait_state(SEQ_REGULATE, 200_000);
    leave_to_off();

    // No valid image: normal start
    enter_standby(SEQ_REGULATE, 800, 800.0);
    takeover(1'b1, 1'b0);
    if (ctrl.state != SEQ_PREBIAS) fail("takeover without an image did not start in PREBIAS");
    plant.twin_on = 1'b0;
    wait_state(SEQ_REGULATE, 200_000);
    leave_to_off();

    // Not requested: stays OFF
    enter_standby(SEQ_REGULATE, 800, 800.0);
    cfg.sw_en = 1'b0;
    wait_cycles(3);
    takeover(1'b1, 1'b1);
    wait_cycles(3);
    if (ctrl.state != SEQ_OFF) fail("takeover without a request left OFF");
    leave_to_off();
  endtask

  // Unplanned: wait for the phases, then resume or start through PREBIAS
  // Unplanned takeover of an image, with every phase held not ready
  task automatic takeover_unready(seq_state_e state, int ref_mv, real vout);
    enter_standby(state, ref_mv, vout);
    ready_forced = 1'b1;
    ready_force_value = 1'b0;
    takeover(1'b0, 1'b1);
  endtask

  task automatic unplanned_case(seq_state_e state, int ref_mv, real vout, int ready_after,
                                seq_state_e want);
    takeover_unready(state, ref_mv, vout);
    plant.twin_on = 1'b0;
    plant.leak_mv = 0.0;
    wait_cycles(ready_after);
    if (ctrl.state != SEQ_STANDBY || !ctrl.hold || adc_ref_code != ref_mv_t'(ref_mv)) begin
      fail($sformatf("takeover wait in %s at %0d mV", ctrl.state.name(), adc_ref_code));
    end
    ready_force_value = 1'b1;
    wait_cycles(3);
    if (ctrl.state != want) begin
      fail($sformatf("unplanned takeover of a %s image at %0.0f mV went to %s, expected %s",
                     state.name(), vout, ctrl.state.name(), want.name()));
    end
    plant.leak_mv = 0.0004;
    wait_state(SEQ_REGULATE, 200_000);
    wait_cycles(40 * CLK_PER_US);
    if (!pgood) fail("pgood low after an unplanned takeover");
    leave_to_off();
  endtask

  // Unplanned takeover at 700 mV with the phases late, into the ramp from the
  // measured output, 20 us into that ramp
  task automatic measured_ramp_700();
    takeover_unready(SEQ_REGULATE, 800, 700.0);
    plant.twin_on = 1'b0;
    plant.leak_mv = 0.0;
    wait_cycles(500);
    ready_force_value = 1'b1;
    wait_cycles(3);
    if (ctrl.state != SEQ_RAMP) fail($sformatf("ramp from 700 mV went to %s", ctrl.state.name()));
    wait_cycles(20 * CLK_PER_US);
  endtask

  // Total current near both ends of its range at a ramp from the measured
  // output. A sum in the top half of the positive range still backs the ramp
  // off, and one in the bottom half of the negative range never does.
  task automatic test_xs_resume_full_scale();
    int ref_before;
    measured_ramp_700();

    ref_before = int'(adc_ref_code);
    itotal_in = itot_t'(3000);
    wait_cycles(20 * int'(cfg.ramp_div) + 2 * ADC_SAMPLE_CYCLES);
    if (int'(adc_ref_code) > ref_before - 19) begin
      fail($sformatf("ramp at %0d mV with a total of 3000, %0d mV before", adc_ref_code,
                     ref_before));
    end

    ref_before = int'(adc_ref_code);
    itotal_in = itot_t'(-3000);
    wait_cycles(20 * int'(cfg.ramp_div));
    if (int'(adc_ref_code) <= ref_before - 19) begin
      fail($sformatf("ramp at %0d mV with a total of -3000, %0d mV before", adc_ref_code,
                     ref_before));
    end

    itotal_in = '0;
    plant.leak_mv = 0.0004;
    wait_state(SEQ_REGULATE, 200_000);
    leave_to_off();
  endtask

  task automatic test_xs_unplanned();
    unplanned_case(SEQ_REGULATE, 800, 800.0, 500, SEQ_REGULATE);
    unplanned_case(SEQ_REGULATE, 800, 806.0, 3000, SEQ_REGULATE);
    unplanned_case(SEQ_REGULATE, 800, 760.0, 500, SEQ_RAMP);
    unplanned_case(SEQ_REGULATE, 800, 830.0, 500, SEQ_PREBIAS);
    unplanned_case(SEQ_RAMP, 640, 640.0, 500, SEQ_PREBIAS);
    unplanned_case(SEQ_REGULATE, 760, 760.0, 10, SEQ_REGULATE);

    // Power-good carried over by an unplanned resume
    enter_standby(SEQ_REGULATE, 800, 800.0);
    xs_mirror.seq.pgood = 1'b1;
    ready_forced = 1'b1;
    ready_force_value = 1'b0;
    takeover(1'b0, 1'b1);
    plant.twin_on = 1'b0;
    plant.leak_mv = 0.0;
    wait_cycles(500);
    ready_force_value = 1'b1;
    wait_cycles(3);
    if (ctrl.state != SEQ_REGULATE || !pgood) fail("pgood not kept at an unplanned resume");
    plant.leak_mv = 0.0004;
    leave_to_off();

    // The ramp from the measured output backs off above 7/8 of the current limit
    begin
      int ref_before;
      measured_ramp_700();
      ref_before = int'(adc_ref_code);
      itotal_in = itot_t'(1261);
      wait_cycles(20 * int'(cfg.ramp_div) + 2 * ADC_SAMPLE_CYCLES);
      if (int'(adc_ref_code) > ref_before - 19) begin
        fail($sformatf("ramp at %0d mV with the current above the limit, %0d mV before", adc_ref_code,
                       ref_before));
      end
      itotal_in = itot_t'(1260);
      wait_cycles(20 * int'(cfg.ramp_div));
      if (int'(adc_ref_code) <= ref_before - 19) fail("ramp did not rise again at 7/8 of the limit");
      itotal_in = '0;
      plant.leak_mv = 0.0004;
      wait_state(SEQ_REGULATE, 200_000);
      leave_to_off();
    end

    // Phases that never get ready: the wait ends at the PREBIAS time limit
    begin
      logic [15:0] limit_before;
      limit_before = cfg.prebias_max_us;
      cfg.prebias_max_us = 16'd20;
      takeover_unready(SEQ_REGULATE, 800, 800.0);
      wait_cycles(18 * CLK_PER_US);
      if (ctrl.state != SEQ_STANDBY) fail($sformatf("wait ended early in %s", ctrl.state.name()));
      wait_cycles(4 * CLK_PER_US);
      if (ctrl.state != SEQ_PREBIAS) fail($sformatf("wait not ended at its limit, %s", ctrl.state.name()));
      if (takeover_waits_expired != 1) fail("expired wait not seen by the model");
      cfg.prebias_max_us = limit_before;
      leave_to_off();
    end

    // Drive lost again while waiting
    takeover_unready(SEQ_REGULATE, 800, 800.0);
    wait_cycles(200);
    own = 1'b0;
    wait_cycles(3);
    ready_force_value = 1'b1;
    wait_cycles(50);
    if (ctrl.state != SEQ_STANDBY) fail("takeover wait survived a drive loss");
    leave_to_off();

    // A hiccup while waiting ends the wait
    takeover_unready(SEQ_REGULATE, 800, 800.0);
    wait_cycles(100);
    pulse_prot(1'b0);
    if (ctrl.state != SEQ_HICCUP) fail("hiccup during the takeover wait");
    ready_force_value = 1'b1;
    plant.twin_on = 1'b0;
    wait_state(SEQ_REGULATE, 300_000);
    leave_to_off();
    $display("takeovers: %0d resumed, %0d restarted", takeover_resumes, takeover_restarts);
    $display("takeovers: %0d ramped from the measured output", takeover_reseeds);
    if (takeover_resumes != 4 || takeover_restarts != 2 || takeover_reseeds != 2 ||
        reseed_preloads != 2) begin
      fail("takeover decisions miscounted");
    end
  endtask

  // Drive loss from every running state
  task automatic test_xs_drive_loss();
    start_rail(0.0);
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STANDBY || ctrl.run) fail("REGULATE drive loss");
    own = 1'b1;
    wait_state(SEQ_RAMP, 5000);
    wait_cycles(500);
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STANDBY) fail("RAMP drive loss");
    own = 1'b1;
    wait_state(SEQ_REGULATE, 200_000);
    cfg.sw_en = 1'b0;
    wait_cycles(1000);
    if (ctrl.state != SEQ_STOP) fail("STOP not entered on a soft stop");
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_OFF) fail("STOP drive loss without a request");
    own = 1'b1;
    cfg.sw_en = 1'b1;
    wait_state(SEQ_PREBIAS, 10);
    wait_cycles(20);
    own = 1'b0;
    wait_cycles(2);
    if (ctrl.state != SEQ_STANDBY) fail("PREBIAS drive loss");
  endtask

  // Random takeovers among the other random actions
  task automatic test_xs_random();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg.ramp_div = 16'($urandom_range(40, 2));
    cfg.pg_delay_us = 16'($urandom_range(30, 0));
    ready_delay_cycles = $urandom_range(1500, 0);
    repeat (150) begin
      wait_cycles($urandom_range(20000, 10));
      case ($urandom_range(8, 0))
        0: cfg.sw_en = !cfg.sw_en;
        1: pulse_prot(1'b0);
        8: begin
          cmd.clear_latch = 1'b1;
          @(negedge clk);
          cmd.clear_latch = 1'b0;
        end
        2: cfg.margin = margin_e'($urandom_range(2, 0));
        3: plant.vout_mv = plant.vout_mv + real'($urandom_range(60, 0)) - 30.0;
        default: begin
          seq_state_e state;
          case ($urandom_range(7, 0))
            0: state = SEQ_RAMP;
            1: state = SEQ_LATCHED;
            default: state = SEQ_REGULATE;
          endcase
          xs_mirror.seq.pgood = $urandom_range(1, 0);
          own = 1'b0;
          plant.twin_on = 1'b1;
          plant.twin_mv = real'($urandom_range(830, 770));
          repeat ($urandom_range(4, 1)) begin
            wait_cycles($urandom_range(3000, 1));
            set_image(state, $urandom_range(830, 770));
            if ($urandom_range(5, 0) == 0) xs_mirror.set_valid = 1'b0;
          end
          wait_cycles($urandom_range(2000, 1));
          takeover($urandom_range(1, 0), xs_mirror.set_valid && $urandom_range(4, 0) != 0);
          plant.twin_on = 1'b0;
        end
      endcase
    end
    own = 1'b1;
    cfg.sw_en = 1'b1;
    cmd.clear_latch = 1'b1;
    @(negedge clk);
    cmd.clear_latch = 1'b0;
    wait_state(SEQ_REGULATE, 400_000);
    $display("xs random: %0d resumed, %0d restarted, %0d latched, %0d power-good carried, %0d mirror reference steps",
             takeover_resumes, takeover_restarts, takeover_latched, pg_credits, mirror_steps);
  endtask

  initial begin
    plant = new();
    errors = 0;
    cycle = 0;
    trace_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "start_0v";
    reset_dut();
    case (test_name)
      "start_0v": test_start_0v();
      "prebias_400": test_prebias_400();
      "prebias_860": test_prebias_860();
      "de_end": test_de_end();
      "prebias_near": test_prebias_near();
      "start_under_load": test_start_under_load();
      "reseed": test_reseed();
      "start_lag": test_start_lag();
      "start_stall": test_start_stall();
      "backoff_lead": test_backoff_lead();
      "pin_low_time": test_pin_low_time();
      "tracking": test_tracking();
      "prebias_round": test_prebias_round();
      "prebias_inflight": test_prebias_inflight();
      "margin": test_margin();
      "pgood": test_pgood();
      "soft_stop": test_soft_stop();
      "hiccup_latch": test_hiccup_latch();
      "tracking_step": test_tracking_step();
      "tracking_sink": test_tracking_sink();
      "prebias_timeout": test_prebias_timeout();
      "prebias_refresh": test_prebias_refresh();
      "upset": test_upset();
      "random": test_random();
      "xs_standby_ref": test_xs_standby_ref();
      "xs_planned": test_xs_planned();
      "xs_unplanned": test_xs_unplanned();
      "xs_resume_full_scale": test_xs_resume_full_scale();
      "xs_drive_loss": test_xs_drive_loss();
      "xs_random": test_xs_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    $display("feed-forward steps: %0d rising, %0d falling", ff_up, ff_down);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
