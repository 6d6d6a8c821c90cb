// Pin and rail monitors

typedef enum int {
  PIN_TRI  = 0,
  PIN_LOW  = 1,
  PIN_HIGH = 2
} pin_state_e;

// Pulse widths, dead time and runts at every stage input
class tk_pulse_monitor;

  int unsigned num_ch;
  int unsigned min_on;
  int unsigned min_off;
  int unsigned dead_time;
  int unsigned cut_window = 2;

  // A raised bound waits out the commit and the DPWM's pipeline before it applies
  int unsigned raise_delay = 24;
  int unsigned pending_bound[3];
  longint unsigned pending_cycle[3];
  bit bound_pending[3];

  pin_state_e state[MAX_CH];
  int unsigned run_length[MAX_CH];
  pin_state_e before_tri[MAX_CH];
  longint unsigned high_end_cycle[MAX_CH];
  bit had_pulse[MAX_CH];
  longint unsigned short_high_cycle[MAX_CH];
  bit short_high_pending[MAX_CH];

  int unsigned pulses[MAX_CH];
  int unsigned runt_high[MAX_CH];
  int unsigned runt_gap[MAX_CH];
  int unsigned dead_time_violations[MAX_CH];
  int unsigned cut_pulses[MAX_CH];
  int unsigned min_high[MAX_CH];
  int unsigned max_high[MAX_CH];
  longint unsigned rise_cycles[MAX_CH][$];
  longint unsigned last_rise[MAX_CH];
  string first_violation;

  function new(int unsigned num_ch);
    reg_dpwm_t dpwm;
    this.num_ch = num_ch;
    dpwm = cfg_reset_value(REG_DPWM, num_ch);
    min_on = dpwm.min_on;
    min_off = dpwm.min_off;
    dead_time = dpwm.dead_time;
    clear();
  endfunction

  // Bounds of the active DPWM word. A lower value applies at once, a higher one raise_delay cycles later.
  function void set_bounds(longint unsigned cycle, reg_dpwm_t dpwm);
    int unsigned wanted[3];
    int unsigned now[3];
    wanted = '{dpwm.min_on, dpwm.min_off, dpwm.dead_time};
    now = '{min_on, min_off, dead_time};
    for (int i = 0; i < 3; i++) begin
      if (wanted[i] <= now[i]) begin
        now[i] = wanted[i];
        bound_pending[i] = 1'b0;
      end else if (!bound_pending[i] || pending_bound[i] != wanted[i]) begin
        bound_pending[i] = 1'b1;
        pending_bound[i] = wanted[i];
        pending_cycle[i] = cycle + raise_delay;
      end else if (cycle >= pending_cycle[i]) begin
        now[i] = wanted[i];
        bound_pending[i] = 1'b0;
      end
    end
    min_on = now[0];
    min_off = now[1];
    dead_time = now[2];
  endfunction

  function void clear();
    for (int k = 0; k < MAX_CH; k++) begin
      state[k] = PIN_TRI;
      run_length[k] = 0;
      before_tri[k] = PIN_TRI;
      had_pulse[k] = 1'b0;
      short_high_pending[k] = 1'b0;
      pulses[k] = 0;
      runt_high[k] = 0;
      runt_gap[k] = 0;
      dead_time_violations[k] = 0;
      cut_pulses[k] = 0;
      min_high[k] = 0;
      max_high[k] = 0;
      rise_cycles[k].delete();
    end
    first_violation = "";
  endfunction

  function void clear_counts();
    for (int k = 0; k < MAX_CH; k++) begin
      pulses[k]   = 0;
      min_high[k] = 0;
      max_high[k] = 0;
      rise_cycles[k].delete();
    end
  endfunction

  function void note(string what);
    if (first_violation == "") first_violation = what;
    $display("[%0t] PULSE %s", $time, what);
  endfunction

  // released is high when the pads were released or a channel lost bias this cycle, and cut
  // when the DPWM saw its negative limit or a shutdown in the cycle before
  function void sample (longint unsigned cycle, int unsigned ch, pin_state_e now, bit released,
                        bit cut);
    pin_state_e last;
    last = state[ch];

    // A short pulse is a runt unless bias, drive or reset dropped right after it
    if (short_high_pending[ch]) begin
      if (released) begin
        short_high_pending[ch] = 1'b0;
        cut_pulses[ch]++;
      end else if (cycle - short_high_cycle[ch] >= cut_window) begin
        short_high_pending[ch] = 1'b0;
        runt_high[ch]++;
        note($sformatf(
             "ch%0d high pulse shorter than %0d counts at cycle %0d",
             ch,
             min_on,
             short_high_cycle[ch]
             ));
      end
    end
    if (released) had_pulse[ch] = 1'b0;

    if (now == last) begin
      run_length[ch]++;
      return;
    end

    // Segment that just ended
    if (last == PIN_HIGH) begin
      high_end_cycle[ch] = cycle;
      had_pulse[ch] = 1'b1;
      if (min_high[ch] == 0 || run_length[ch] < min_high[ch]) min_high[ch] = run_length[ch];
      if (run_length[ch] > max_high[ch]) max_high[ch] = run_length[ch];
      if (run_length[ch] < min_on && !released && !cut) begin
        short_high_pending[ch] = 1'b1;
        short_high_cycle[ch]   = cycle;
      end else if (run_length[ch] < min_on) begin
        cut_pulses[ch]++;
      end
    end
    if (last == PIN_TRI && now != PIN_TRI && before_tri[ch] != PIN_TRI && before_tri[ch] != now) begin
      if (run_length[ch] < dead_time) begin
        dead_time_violations[ch]++;
        note($sformatf("ch%0d dead time %0d counts at cycle %0d", ch, run_length[ch], cycle));
      end
    end
    if (dead_time != 0 && ((last == PIN_HIGH && now == PIN_LOW) || (last == PIN_LOW && now == PIN_HIGH))) begin
      dead_time_violations[ch]++;
      note($sformatf("ch%0d switched without dead time at cycle %0d", ch, cycle));
    end

    // Segment that starts
    if (now == PIN_HIGH) begin
      pulses[ch]++;
      if (had_pulse[ch] && cycle - high_end_cycle[ch] < min_off) begin
        runt_gap[ch]++;
        note($sformatf(
             "ch%0d off-time %0d counts at cycle %0d", ch, cycle - high_end_cycle[ch], cycle));
      end
      last_rise[ch] = cycle;
      rise_cycles[ch].push_back(cycle);
      if (rise_cycles[ch].size() > 512) void'(rise_cycles[ch].pop_front());
    end
    if (now == PIN_TRI) before_tri[ch] = last;
    state[ch] = now;
    run_length[ch] = 1;
  endfunction

  function int unsigned violations();
    int unsigned total;
    total = 0;
    for (int k = 0; k < num_ch; k++) total += runt_high[k] + runt_gap[k] + dead_time_violations[k];
    return total;
  endfunction

  // Channels that produced a pulse within the last window cycles
  function int unsigned switching_count(longint unsigned cycle, longint unsigned window);
    int unsigned count;
    count = 0;
    for (int k = 0; k < num_ch; k++) begin
      if (pulses[k] > 0 && cycle - last_rise[k] <= window) count++;
    end
    return count;
  endfunction

  // Mean turn-on offset error of channel ch against ref_ch, in counts, over the recorded rises
  function real offset_error(int unsigned ref_ch, int unsigned ch, real expected,
                             int unsigned period, output int unsigned used);
    real sum;
    int  ref_index;
    real delta;
    sum = 0.0;
    used = 0;
    ref_index = 0;
    for (int i = 0; i < rise_cycles[ch].size(); i++) begin
      longint unsigned t;
      t = rise_cycles[ch][i];
      while (ref_index + 1 < rise_cycles[ref_ch].size() && rise_cycles[ref_ch][ref_index+1] <= t)
      ref_index++;
      if (rise_cycles[ref_ch].size() == 0 || rise_cycles[ref_ch][ref_index] > t) continue;
      delta = real'(t - rise_cycles[ref_ch][ref_index]) - expected;
      while (delta >= real'(period) / 2.0) delta -= real'(period);
      while (delta < -real'(period) / 2.0) delta += real'(period);
      sum += delta;
      used++;
    end
    return used > 0 ? sum / real'(used) : 1.0e9;
  endfunction

endclass

// Output voltage window, extremes and settling
class tk_vout_monitor;

  real window_min_v;
  real window_max_v;
  longint unsigned window_start;
  real band_low_v;
  real band_high_v;
  longint unsigned last_outside;
  bit ever_outside;
  real sum_v;
  longint unsigned samples;

  function void start(longint unsigned cycle, real low_v, real high_v, real vout_v);
    window_start = cycle;
    window_min_v = vout_v;
    window_max_v = vout_v;
    band_low_v = low_v;
    band_high_v = high_v;
    last_outside = cycle;
    ever_outside = 1'b0;
    sum_v = 0.0;
    samples = 0;
  endfunction

  function void sample (longint unsigned cycle, real vout_v);
    if (vout_v < window_min_v) window_min_v = vout_v;
    if (vout_v > window_max_v) window_max_v = vout_v;
    if (vout_v < band_low_v || vout_v > band_high_v) begin
      last_outside = cycle;
      ever_outside = 1'b1;
    end
    sum_v += vout_v;
    samples++;
  endfunction

  function real mean_v();
    return samples > 0 ? sum_v / real'(samples) : 0.0;
  endfunction

  // Cycles from the window start until the output last came back inside the band
  function longint unsigned settle_cycles();
    return ever_outside ? last_outside + 1 - window_start : 0;
  endfunction

endclass

// Per-phase current averages and their spread
class tk_share_monitor;

  real sum_a[MAX_CH];
  longint unsigned samples;

  function void start();
    foreach (sum_a[k]) sum_a[k] = 0.0;
    samples = 0;
  endfunction

  function void sample (tk_plant plant);
    foreach (sum_a[k]) sum_a[k] += plant.phase_a[k];
    samples++;
  endfunction

  function real mean_a(int unsigned ch);
    return samples > 0 ? sum_a[ch] / real'(samples) : 0.0;
  endfunction

  // Largest deviation from the average of the given channels, as a fraction of it
  function real spread(bit use_ch[MAX_CH]);
    real total;
    real worst;
    real dev;
    int unsigned count;
    total = 0.0;
    count = 0;
    foreach (use_ch[k]) begin
      if (use_ch[k]) begin
        total += mean_a(k);
        count++;
      end
    end
    if (count == 0 || total == 0.0) return 1.0e9;
    total = total / real'(count);
    worst = 0.0;
    foreach (use_ch[k]) begin
      if (use_ch[k]) begin
        dev = (mean_a(k) - total) / total;
        if (dev < 0.0) dev = -dev;
        if (dev > worst) worst = dev;
      end
    end
    return worst;
  endfunction

endclass
