// Smart power stages: bias and ready, current and temperature samples, faults

typedef enum int {
  STAGE_FAULT_NONE,
  STAGE_FAULT_OPEN,
  STAGE_FAULT_SHORT,
  STAGE_FAULT_STUCK_SENSOR,
  STAGE_FAULT_OVERTEMP,
  STAGE_FAULT_READY_LOST
} stage_fault_e;

class tk_stage_model;

  int unsigned num_ch;
  tk_plant plant;
  int unsigned ready_delay_cycles = 10 * CLK_PER_US;
  int unsigned hold_up_cycles = 5 * CLK_PER_US;
  int unsigned isense_period = ADC_SAMPLE_CYCLES;
  int unsigned isense_stagger = 2;
  int unsigned isense_offset = 0;
  int unsigned temp_period = 80;
  real ambient_c = 45.0;
  real thermal_c_per_a = 2.5;

  bit ready[MAX_CH];
  int unsigned bias_on_cycles[MAX_CH];
  int unsigned bias_off_cycles[MAX_CH];
  real temp_c[MAX_CH];
  stage_fault_e fault[MAX_CH];
  isense_t stuck_value[MAX_CH];
  temp_t overtemp_value = 8'd160;

  // Stage outputs for this cycle
  bit isense_valid[MAX_CH];
  isense_t isense[MAX_CH];
  bit temp_valid[MAX_CH];
  temp_t temp[MAX_CH];

  function new(int unsigned num_ch, tk_plant plant);
    this.num_ch = num_ch;
    this.plant  = plant;
    if (!$value$plusargs("isense_stagger=%d", isense_stagger)) isense_stagger = 2;
    reset();
  endfunction

  function void reset();
    for (int k = 0; k < MAX_CH; k++) begin
      ready[k] = 1'b0;
      bias_on_cycles[k] = 0;
      bias_off_cycles[k] = hold_up_cycles;
      temp_c[k] = ambient_c;
      fault[k] = STAGE_FAULT_NONE;
      isense_valid[k] = 1'b0;
      isense[k] = '0;
      temp_valid[k] = 1'b0;
      temp[k] = temp_t'(int'(ambient_c));
    end
  endfunction

  function void inject(int unsigned ch, stage_fault_e kind);
    fault[ch] = kind;
    case (kind)
      STAGE_FAULT_OPEN: plant.open_phase[ch] = 1'b1;
      STAGE_FAULT_SHORT: plant.shorted_high_side[ch] = 1'b1;
      STAGE_FAULT_STUCK_SENSOR: stuck_value[ch] = isense[ch];
      default: ;
    endcase
  endfunction

  // A stage that lost ready has shut its own FETs off
  function bit forced_off(int unsigned ch);
    return fault[ch] == STAGE_FAULT_READY_LOST;
  endfunction

  static function isense_t current_code(real amps);
    int code;
    code = int'($floor(amps / 0.05 + 0.5));
    if (code > 511) code = 511;
    if (code < -512) code = -512;
    return isense_t'(code);
  endfunction

  function void step(longint unsigned cycle, bit bias[MAX_CH]);
    for (int k = 0; k < MAX_CH; k++) begin
      // Bias and ready
      if (bias[k]) begin
        bias_off_cycles[k] = 0;
        if (bias_on_cycles[k] < ready_delay_cycles) bias_on_cycles[k]++;
        if (bias_on_cycles[k] >= ready_delay_cycles) ready[k] = 1'b1;
      end else begin
        bias_on_cycles[k] = 0;
        if (bias_off_cycles[k] < hold_up_cycles) bias_off_cycles[k]++;
        if (bias_off_cycles[k] >= hold_up_cycles) ready[k] = 1'b0;
      end
      if (fault[k] == STAGE_FAULT_READY_LOST) ready[k] = 1'b0;

      // Current sense, channels spread over the sample period unless the stagger is zero
      isense_valid[k] = ((cycle + isense_offset + isense_stagger * k) % isense_period) == 0;
      if (isense_valid[k]) begin
        isense[k] = fault[k] == STAGE_FAULT_STUCK_SENSOR ? stuck_value[k] :
            current_code(plant.phase_a[k]);
      end

      // Temperature follows the phase current slowly
      temp_c[k] += (ambient_c + thermal_c_per_a * (plant.phase_a[k] < 0.0 ? -plant.phase_a[k] : plant.phase_a[k]) - temp_c[k]) * 1.0e-5;
      temp_valid[k] = ((cycle + 7 * k) % temp_period) == 0;
      if (temp_valid[k]) begin
        temp[k] = fault[k] == STAGE_FAULT_OVERTEMP ? overtemp_value : temp_t'(int'(temp_c[k]));
      end
    end
  endfunction

endclass
