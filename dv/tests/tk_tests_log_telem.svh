// Top-level test of the fault log and telemetry readback

// A stored log word to strike, served by tk_log_strike at the next falling edge
class tk_log_strike_request;
  static int slot = -1;
  static logic [LOG_CODE_W-1:0] mask;
  static int serial = 0;
endclass

class tk_test_log_telem extends tk_test;

  // Plant measurements between the telemetry clear and the readback
  bit measuring;
  longint unsigned measure_cycles;
  real vout_sum_v;
  real current_sum_a;
  real energy_j;
  real charge_c;
  real vout_min_v;
  real vout_max_v;
  real current_min_a;
  real current_max_a;
  real phase_sum_a[MAX_CH];

  // Recent means, over the last 2,048 cycles
  real recent_vout[$];
  real recent_current[$];
  real recent_phase[MAX_CH][$];

  function new(tk_env env);
    super.new(env, "log_telem");
  endfunction

  // Samples the plant once per cycle while measuring is set
  task measure_loop();
    real vout_v;
    real current_a;
    forever begin
      env.wait_cycles(1);
      vout_v = env.plant.vout_v;
      current_a = env.plant.total_phase_current();
      recent_vout.push_back(vout_v);
      recent_current.push_back(current_a);
      for (int k = 0; k < env.num_ch; k++) recent_phase[k].push_back(env.plant.phase_a[k]);
      if (recent_vout.size() > 2048) begin
        void'(recent_vout.pop_front());
        void'(recent_current.pop_front());
        for (int k = 0; k < env.num_ch; k++) void'(recent_phase[k].pop_front());
      end
      if (!measuring) continue;
      measure_cycles++;
      vout_sum_v += vout_v;
      current_sum_a += current_a;
      energy_j += vout_v * current_a * 12.5e-9;
      charge_c += current_a * 12.5e-9;
      if (vout_v < vout_min_v) vout_min_v = vout_v;
      if (vout_v > vout_max_v) vout_max_v = vout_v;
      if (current_a < current_min_a) current_min_a = current_a;
      if (current_a > current_max_a) current_max_a = current_a;
      for (int k = 0; k < env.num_ch; k++) phase_sum_a[k] += env.plant.phase_a[k];
    end
  endtask

  function real mean(real values[$]);
    real sum;
    sum = 0.0;
    foreach (values[i]) sum += values[i];
    return values.size() > 0 ? sum / real'(values.size()) : 0.0;
  endfunction

  task read_telem(int unsigned index, output logic [31:0] data);
    env.apb.read(ADDR_TELEM_BASE + apb_addr_t'(4 * index), data);
  endtask

  static function real signed16(logic [15:0] value);
    return real'($signed(value));
  endfunction

  // Telemetry against the plant's own values
  task check_telemetry();
    bit err;
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    real mean_vout_mv;
    real mean_current_a;
    real tel_energy_j;
    real tel_charge_c;
    logic [31:0] roles;

    // Clear, then a load step in the window so that the extremes move
    env.apb.write(ADDR_CMD, 32'h0000_0008, 4'hf, err);
    measure_cycles = 0;
    vout_sum_v = 0.0;
    current_sum_a = 0.0;
    energy_j = 0.0;
    charge_c = 0.0;
    vout_min_v = 10.0;
    vout_max_v = -10.0;
    current_min_a = 1.0e3;
    current_max_a = -1.0e3;
    foreach (phase_sum_a[k]) phase_sum_a[k] = 0.0;
    measuring = 1'b1;
    env.wait_us(40.0);
    env.plant.set_load(5.0 * active_count, 10.0);
    env.wait_us(160.0);

    // The sums first, so they close the window nearest to the measurement
    read_telem(TELEM_CHARGE_LO, low);
    measuring = 1'b0;
    read_telem(TELEM_CHARGE_HI, high);
    tel_charge_c = real'($signed({high, low})) * 0.05 * 0.2e-6;
    read_telem(TELEM_ENERGY_LO, low);
    read_telem(TELEM_ENERGY_HI, high);
    tel_energy_j = real'($signed({high, low})) * 1.0e-3 * 0.05 * 0.2e-6;
    sb.measure_band("telem_charge_ratio", tel_charge_c / charge_c, 0.97, 1.03, "ratio");
    sb.measure_band("telem_energy_ratio", tel_energy_j / energy_j, 0.97, 1.03, "ratio");
    read_telem(TELEM_SAMPLES, data);
    sb.measure_band("telem_samples", real'(data), real'(measure_cycles) / 16.0 - 3.0,
                    real'(measure_cycles) / 16.0 + 3.0, "samples");

    // Averages against the means of the last 2,048 cycles, many time constants
    mean_vout_mv = mean(recent_vout) * 1000.0;
    mean_current_a = mean(recent_current);
    read_telem(TELEM_VOUT_AVG, data);
    sb.measure_band("telem_vout_avg_mv", real'($signed(data)), mean_vout_mv - 5.0,
                    mean_vout_mv + 5.0, "mV");
    read_telem(TELEM_IOUT_AVG, data);
    sb.measure_band("telem_iout_avg_a", real'($signed(data)) * 0.05,
                    mean_current_a * 0.95 - 0.5, mean_current_a * 1.05 + 0.5, "A");

    // Extremes: the ADC quantizes to 2 mV, and the balance average filters the current
    read_telem(TELEM_VOUT_RANGE, data);
    sb.measure_band("telem_vout_min_mv", signed16(data[15:0]), vout_min_v * 1000.0 - 4.0,
                    vout_min_v * 1000.0 + 4.0, "mV");
    sb.measure_band("telem_vout_max_mv", signed16(data[31:16]), vout_max_v * 1000.0 - 4.0,
                    vout_max_v * 1000.0 + 4.0, "mV");
    read_telem(TELEM_IOUT_RANGE, data);
    sb.measure_band("telem_iout_min_a", signed16(data[15:0]) * 0.05, current_min_a - 0.5,
                    2.0 * active_count + 1.0, "A");
    sb.measure_band("telem_iout_max_a", signed16(data[31:16]) * 0.05, 5.0 * active_count - 1.0,
                    current_max_a + 0.5, "A");

    // Per-phase current and temperature of the switching channels
    env.apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) begin
      real phase_mean_a;
      if (roles[4*k+:3] != 3'(ROLE_ACTIVE)) continue;
      phase_mean_a = mean(recent_phase[k]);
      read_telem(TELEM_PHASE_BASE + k, data);
      sb.info($sformatf("telem_phase%0d_window_mean_a", k), phase_sum_a[k] / real'(measure_cycles),
              "A");
      sb.measure_band($sformatf("telem_phase%0d_temp_c", k), real'(data[23:16]),
                      env.stages.temp_c[k] - 1.5, env.stages.temp_c[k] + 1.5, "degC");
      sb.measure_band($sformatf("telem_phase%0d_iavg_a", k), signed16(data[15:0]) * 0.05,
                      phase_mean_a * 0.9 - 0.5, phase_mean_a * 1.1 + 0.5, "A");
    end
  endtask

  // A retired channel is watched by the environment once its bias is off
  task wait_bias_off(int unsigned channel);
    longint unsigned start;
    start = env.cycle;
    while (env.rif.pad_bias_en[channel] === 1'b1 && env.cycle - start < 100 * CLK_PER_US) begin
      env.wait_cycles(1);
    end
    sb.check(env.rif.pad_bias_en[channel] !== 1'b1, "fault_retired",
             $sformatf("channel %0d still biased", channel));
    env.retired[channel] = 1'b1;
  endtask

  // Waits for a sticky bit, and returns the timestamp read once it is seen
  task wait_fault(fault_code_e code, real timeout_us, output logic [31:0] seen_ts);
    logic [31:0] faults;
    longint unsigned start;
    start = env.cycle;
    do begin
      env.apb.read(ADDR_FAULT_STATUS, faults, 0);
    end while (!faults[code] && env.cycle - start < longint'(timeout_us * CLK_PER_US));
    sb.check(faults[code], $sformatf("fault_%s_seen", code.name()), "sticky bit low");
    env.apb.read(ADDR_TIMESTAMP, seen_ts, 0);
  endtask

  task check_log(fault_code_e codes[2], int unsigned channels[2], logic [31:0] ts_before[2],
                 logic [31:0] ts_after[2]);
    logic [31:0] status;
    logic [31:0] faults;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] last_ts;
    int unsigned depth;
    int unsigned count;
    int unsigned oldest;
    int unsigned found;

    depth = env.regs.log_depth();
    env.apb.read(ADDR_LOG_STATUS, status);
    env.apb.read(ADDR_FAULT_STATUS, faults);
    count = status[15:8];
    sb.measure_band("log_count", real'(count), 2.0, real'(depth), "entries");
    sb.measure_max("log_overflow", real'(status[31:16]), 0.0, "entries");
    oldest = (int'(status[7:0]) + depth - count) % depth;

    // Oldest first: timestamps never fall, every code has its sticky bit, and
    // the injected faults come in injection order inside their time windows
    found = 0;
    last_ts = 0;
    for (int unsigned age = 0; age < count; age++) begin
      int unsigned slot;
      fault_code_e code;
      slot = (oldest + age) % depth;
      env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot), word0);
      env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * slot + 4), word1);
      code = fault_code_e'(word1[24:20]);
      $display("LOG %0d slot %0d: t %0d us %s ch %0d value 0x%04h", age, slot, word0, code.name(),
               word1[19:16], word1[15:0]);
      sb.check(!word1[31], "log_entry_clean", $sformatf("slot %0d flagged uncorrectable", slot));
      sb.check(word0 >= last_ts, "log_time_order", $sformatf("slot %0d at %0d us", slot, word0));
      sb.check(faults[code], "log_code_sticky", $sformatf("%s logged, sticky low", code.name()));
      last_ts = word0;
      if (found < 2 && code == codes[found] && word1[19:16] == channels[found]) begin
        sb.measure_band($sformatf("log_%s_timestamp_us", code.name()), real'(word0),
                        real'(ts_before[found]), real'(ts_after[found]), "us");
        found++;
      end
    end
    sb.check(found == 2, "log_faults_in_order", $sformatf("%0d of 2 injected faults found", found));

    // A slot past the build's depth answers PSLVERR, checked by the register model
    if (depth < 64) env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * depth), word0);
  endtask

  // A single error in one stored entry is repaired by the scrub walk, and a
  // double error in another is raised as STORE_DED of the log and flagged on read
  task check_log_upsets();
    logic [31:0] status;
    logic [31:0] faults;
    logic [31:0] store;
    logic [31:0] word1;
    logic [31:0] last;
    int unsigned depth;
    int unsigned oldest;
    int unsigned single_slot;
    int unsigned double_slot;
    int unsigned corrected_before;
    bit err;

    depth = env.regs.log_depth();
    env.apb.write(ADDR_FAULT_STATUS, 32'h001f_fffe, 4'hf, err);
    env.apb.read(ADDR_LOG_STATUS, status);
    oldest = (int'(status[7:0]) + depth - int'(status[15:8])) % depth;
    single_slot = oldest;
    double_slot = (oldest + 1) % depth;
    env.apb.read(ADDR_STORE_STATUS, store);
    corrected_before = store[15:0];

    tk_log_strike_request::mask = LOG_CODE_W'(1) << 20;
    tk_log_strike_request::slot = single_slot;
    tk_log_strike_request::serial++;
    env.wait_cycles(4);
    tk_log_strike_request::mask = (LOG_CODE_W'(1) << 3) | (LOG_CODE_W'(1) << 60);
    tk_log_strike_request::slot = double_slot;
    tk_log_strike_request::serial++;
    env.wait_cycles(4);

    // One scrub pass, 4,096 cycles at most
    env.wait_cycles(4096);
    env.apb.read(ADDR_STORE_STATUS, store);
    sb.measure_min("log_single_corrected", real'(store[15:0] - corrected_before), 1.0, "words");
    env.apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(faults[FLT_STORE_DED], "log_double_raised", "STORE_DED sticky bit low");
    env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * double_slot + 4), word1);
    sb.check(word1[31], "log_double_flagged", $sformatf("slot %0d word 1 0x%08h", double_slot, word1));
    env.apb.read(ADDR_LOG_STATUS, status);
    env.apb.read(ADDR_LOG_BASE + apb_addr_t'(8 * ((int'(status[7:0]) + depth - 1) % depth) + 4), last);
    sb.check(last[24:20] == 5'(FLT_STORE_DED) && last[15:0] == {2'(STORE_LOG), 8'd0, 6'(double_slot)},
             "log_double_logged", $sformatf("newest entry 0x%08h", last));
  endtask

  virtual task run();
    real took_us;
    fault_code_e codes[2];
    int unsigned channels[2];
    logic [31:0] ts_before[2];
    logic [31:0] ts_after[2];
    logic [31:0] status;

    fork
      measure_loop();
    join_none

    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(2.0 * active_count, 10.0);
    env.wait_us(150.0);
    check_telemetry();

    // A fresh log holds no entry from the start-up
    env.apb.read(ADDR_LOG_STATUS, status);
    sb.info("log_entries_after_startup", real'(status[15:8]), "entries");

    // Overtemperature of one stage, then lost ready of another
    codes = '{FLT_OT, FLT_READY};
    channels[0] = env.num_ch == SMALL_NUM_CH ? 1 : 4;
    channels[1] = 2;
    env.apb.read(ADDR_TIMESTAMP, ts_before[0]);
    env.stages.inject(channels[0], STAGE_FAULT_OVERTEMP);
    wait_fault(FLT_OT, 200.0, ts_after[0]);
    wait_bias_off(channels[0]);
    env.wait_us(60.0);
    env.apb.read(ADDR_TIMESTAMP, ts_before[1]);
    env.stages.inject(channels[1], STAGE_FAULT_READY_LOST);
    wait_fault(FLT_READY, 50.0, ts_after[1]);
    wait_bias_off(channels[1]);
    env.wait_us(60.0);

    check_log(codes, channels, ts_before, ts_after);
    check_log_upsets();
    check_pins("log_telem");
  endtask

endclass

// Telemetry with every channel switching, so that the PHASE word of the last
// channel is read against the plant as well
class tk_test_telem_phases extends tk_test_log_telem;

  function new(tk_env env);
    super.new(env);
    name = "telem_phases";
  endfunction

  virtual task run();
    real took_us;

    fork
      measure_loop();
    join_none

    write_field_phase(env.num_ch, 0);
    env.wait_us(2.0);
    start_rail();
    wait_pgood(2000.0, took_us);
    env.plant.set_load(2.0 * active_count, 10.0);
    env.wait_us(150.0);
    check_telemetry();
    check_pins("telem_phases");
  endtask

endclass
