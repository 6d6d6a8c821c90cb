// Averaged per-phase buck power train

class tk_plant;

  real vin_v = 5.0;
  real inductance_h = 220.0e-9;
  real capacitance_f = 3.0e-3;
  real step_s = 12.5e-9;
  real diode_v = 0.7;
  real stage_rating_a = 12.0;
  real phase_ohm[MAX_CH];
  real phase_a[MAX_CH];
  real vout_v;

  // Load current source with slew
  real load_a;
  real load_target_a;
  real load_slew_a_per_s;

  // Output voltage below which the load acts as a resistor
  real load_knee_v = 0.6;

  // Output short to ground, 0 when absent
  real short_ohm;

  // Power-train faults
  bit open_phase[MAX_CH];
  bit shorted_high_side[MAX_CH];
  bit shorted_low_side[MAX_CH];

  // Extremes of the phase currents, for the stage rating and the negative limit
  real peak_phase_a;
  real lowest_phase_a;

  function new();
    // A few milliohm per phase, every phase a little different
    for (int k = 0; k < MAX_CH; k++) begin
      phase_ohm[k] = 2.6e-3 + 0.15e-3 * ((k * 5) % 7);
    end
    reset_state(0.0);
  endfunction

  function void reset_state(real vout);
    vout_v = vout;
    foreach (phase_a[k]) phase_a[k] = 0.0;
    load_a = 0.0;
    load_target_a = 0.0;
    load_slew_a_per_s = 1.0e9;
    peak_phase_a = 0.0;
    lowest_phase_a = 0.0;
  endfunction

  function void set_load(real amps, real slew_a_per_us);
    load_target_a = amps;
    load_slew_a_per_s = slew_a_per_us * 1.0e6;
  endfunction

  // Below the knee the load behaves as a resistor, so a cold start sees no fixed current
  function real load_current();
    real scale;
    scale = vout_v >= load_knee_v ? 1.0 : (vout_v > 0.0 ? vout_v / load_knee_v : 0.0);
    return load_a * scale;
  endfunction

  function real total_phase_current();
    real sum;
    sum = 0.0;
    foreach (phase_a[k]) sum += phase_a[k];
    return sum;
  endfunction

  // One clock step: drive[k] is 0 tri-state, 1 low side, 2 high side
  function void step(int drive[MAX_CH], bit bias[MAX_CH]);
    real switch_v;
    real next_a;
    real max_step;

    // Load slew
    max_step = load_slew_a_per_s * step_s;
    if (load_a < load_target_a)
      load_a = (load_target_a - load_a > max_step) ? load_a + max_step : load_target_a;
    else if (load_a > load_target_a)
      load_a = (load_a - load_target_a > max_step) ? load_a - max_step : load_target_a;

    // Phase currents, updated before the output (semi-implicit step)
    for (int k = 0; k < MAX_CH; k++) begin
      if (open_phase[k]) begin
        phase_a[k] = 0.0;
        continue;
      end
      if (shorted_high_side[k] && bias[k]) begin
        switch_v = vin_v;
      end else if (shorted_low_side[k] && bias[k]) begin
        switch_v = 0.0;
      end else if (drive[k] == 2) begin
        switch_v = vin_v;
      end else if (drive[k] == 1) begin
        switch_v = 0.0;
      end else if (phase_a[k] > 0.0) begin
        switch_v = -diode_v;
      end else if (phase_a[k] < 0.0) begin
        switch_v = vin_v + diode_v;
      end else begin
        switch_v = vout_v;
      end
      next_a = phase_a[k] + (switch_v - vout_v - phase_a[k] * phase_ohm[k]) * step_s / inductance_h;

      // Body diodes stop the freewheeling current at zero
      if (drive[k] == 0 && !((shorted_high_side[k] || shorted_low_side[k]) && bias[k]) && (next_a * phase_a[k] < 0.0 || phase_a[k] == 0.0)) begin
        next_a = 0.0;
      end
      phase_a[k] = next_a;
      if (phase_a[k] > peak_phase_a) peak_phase_a = phase_a[k];
      if (phase_a[k] < lowest_phase_a) lowest_phase_a = phase_a[k];
    end

    vout_v += (total_phase_current() - load_current() - (short_ohm > 0.0 ? vout_v / short_ohm : 0.0)) *
        step_s / capacitance_f;
    if (vout_v < 0.0) vout_v = 0.0;
  endfunction

endclass
