// Window ADC: 5 MSa/s, 2 mV per LSB, one conversion of latency

class tk_adc_model;

  int unsigned period_cycles = ADC_SAMPLE_CYCLES;
  int unsigned phase = 5;
  real noise_mv = 0.0;
  longint unsigned sample_index;

  // Conversion in flight
  bit started;
  int unsigned held_ref_mv;
  real held_vout_mv;

  // Spikes added to chosen samples, and codes that replace whole samples
  int spike_lsb[longint unsigned];
  adc_err_t forced_codes[$];

  // Last delivered sample, for the monitors
  adc_err_t last_code;
  longint unsigned last_cycle;

  function void reset();
    started = 1'b0;
    sample_index = 0;
    forced_codes.delete();
  endfunction

  static function adc_err_t quantize(real error_mv);
    real lsb;
    int  code;
    lsb  = error_mv / 2.0;
    code = (lsb >= 0.0) ? int'($floor(lsb + 0.5)) : -int'($floor(-lsb + 0.5));
    if (code > 255) code = 255;
    if (code < -256) code = -256;
    return adc_err_t'(code);
  endfunction

  // Gaussian noise by Box-Muller on $urandom
  function real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1000000, 1))) / 1000001.0;
    u2 = (real'($urandom_range(1000000, 0))) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Called once a cycle, a conversion starts when the previous one is delivered
  function void step(longint unsigned cycle, int unsigned ref_mv, real vout_v, output bit valid,
                     output adc_err_t code);
    real error_mv;
    int  spiked;
    valid = 1'b0;
    code  = '0;
    if ((cycle % period_cycles) != phase) return;
    if (started) begin
      error_mv = real'(held_ref_mv) - held_vout_mv;
      if (noise_mv > 0.0) error_mv += noise_mv * gaussian();
      code = quantize(error_mv);
      if (spike_lsb.exists(sample_index)) begin
        spiked = int'(code) + spike_lsb[sample_index];
        if (spiked > 255) spiked = 255;
        if (spiked < -256) spiked = -256;
        code = adc_err_t'(spiked);
      end
      if (forced_codes.size() > 0) code = forced_codes.pop_front();
      valid = 1'b1;
      last_code = code;
      last_cycle = cycle;
      sample_index++;
    end
    started = 1'b1;
    held_ref_mv = ref_mv;
    held_vout_mv = vout_v * 1000.0;
  endfunction

endclass
